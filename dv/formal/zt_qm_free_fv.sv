// =============================================================================
// zt_qm_free_fv.sv : free list hands out and takes back each cell once
// =============================================================================

module zt_qm_free_fv #(
    parameter int NB    = 3,
    parameter int CELLS = 16,
    parameter int CW    = $clog2(CELLS),
    parameter int PRE   = 3 * NB,
    parameter int NRET  = NB + 1
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic [          NB-1:0] i_alloc_req,
    input logic [          NB-1:0] i_alloc_pair,
    input logic [        NRET-1:0] i_ret_go,
    input logic [NRET-1:0][CW-1:0] i_ret_id
);

  localparam int WORDS = CELLS / 4;
  localparam int PTR_W = $clog2(WORDS);

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic [NB-1:0]           alloc_gnt;
  logic [CW-1:0]           alloc_id;
  logic [CW-1:0]           alloc_id2;
  logic                    alloc_two;
  logic [NRET-1:0]         ret_req_r;
  logic [NRET-1:0][CW-1:0] ret_id_r;
  logic [NRET-1:0]         ret_gnt;
  logic [CW:0]             free_count;
  logic                    ready;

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
      .i_ret_req   (ret_req_r),
      .i_ret_id    (ret_id_r),
      .o_ret_gnt   (ret_gnt),
      .o_free_count(free_count)
  );

  // ===========================================================================
  // Owners
  // ===========================================================================

  // A returner holds its request until the grant, as the readers and the
  // walker do. It returns only a cell that is out of the free list and that no
  // other returner holds, which the walker proof shows for the chains.
  logic [CELLS-1:0] owned_r;
  logic [CELLS-1:0] held;
  logic [NRET-1:0]  start;
  logic             take_two;

  assign take_two = |(alloc_gnt & i_alloc_pair) && alloc_two;

  always_comb begin
    held = '0;
    for (int r = 0; r < NRET; r++) begin
      if (ret_req_r[r]) begin
        held[ret_id_r[r]] = 1'b1;
      end
    end
    for (int r = 0; r < NRET; r++) begin
      start[r] = ready && i_ret_go[r] && !ret_req_r[r] && owned_r[i_ret_id[r]] && !held[i_ret_id[r]];
      if (start[r]) begin
        held[i_ret_id[r]] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < CELLS; c++) begin
        owned_r[c] <= (c < PRE);
      end
      ret_req_r <= '0;
      ret_id_r  <= '0;
    end else begin
      for (int r = 0; r < NRET; r++) begin
        if (start[r]) begin
          ret_req_r[r] <= 1'b1;
          ret_id_r[r]  <= i_ret_id[r];
        end
        if (ret_gnt[r]) begin
          ret_req_r[r]         <= 1'b0;
          owned_r[ret_id_r[r]] <= 1'b0;
        end
      end
      if (|alloc_gnt) begin
        owned_r[alloc_id] <= 1'b1;
        if (take_two) begin
          owned_r[alloc_id2] <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Free list contents
  // ===========================================================================

  // Slots of the accumulator, the pop buffer and the RAM. The words from the
  // read pointer on, with a word still on its way out, hold free cells.
  localparam int SLOTS = 4 + 8 + 4 * WORDS;

  logic [PTR_W-1:0]          first_word;
  logic [PTR_W:0]            live_words;
  logic [WORDS-1:0]          word_live;
  logic [SLOTS-1:0]          slot_live;
  logic [SLOTS-1:0][CW-1:0]  slot_id;
  logic [CELLS-1:0]          in_free;
  logic [SLOTS-1:0]          repeated;
  logic [CW:0]               free_cells;
  logic [PTR_W-1:0]          pend_word;
  logic                      held_twice;
  logic                      held_free;
  logic                      pend_ok;

  always_comb begin
    first_word = u_free.rd_ptr_r - PTR_W'(u_free.rd_pend_r);
    live_words = u_free.words_r + (PTR_W + 1)'(u_free.rd_pend_r);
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
      word_live[w] = ({1'b0, PTR_W'(PTR_W'(w) - first_word)} < live_words);
      for (int k = 0; k < 4; k++) begin
        slot_live[12+4*w+k] = word_live[w];
        slot_id[12+4*w+k]   = u_free.u_ram.g_flops.mem[w][k*CW+:CW];
      end
    end

    in_free  = '0;
    repeated = '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (slot_live[i]) begin
        in_free[slot_id[i]] = 1'b1;
      end
      for (int j = i + 1; j < SLOTS; j++) begin
        if (slot_live[i] && slot_live[j] && slot_id[i] == slot_id[j]) begin
          repeated[i] = 1'b1;
        end
      end
    end

    free_cells = '0;
    for (int c = 0; c < CELLS; c++) begin
      free_cells = free_cells + (CW + 1)'(!owned_r[c]);
    end

    held_twice = 1'b0;
    held_free  = 1'b0;
    for (int r = 0; r < NRET; r++) begin
      held_free = held_free || (ret_req_r[r] && !owned_r[ret_id_r[r]]);
      for (int q = r + 1; q < NRET; q++) begin
        held_twice = held_twice || (ret_req_r[r] && ret_req_r[q] && ret_id_r[r] == ret_id_r[q]);
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  a_alloc_free :
  assert property (@(posedge i_clk) !i_rst_n || alloc_gnt == '0 || !owned_r[alloc_id]);

  a_alloc_pair :
  assert property (@(posedge i_clk) !i_rst_n || !take_two || (!owned_r[alloc_id2] && alloc_id2 != alloc_id));

  a_alloc_ready :
  assert property (@(posedge i_clk) !i_rst_n || alloc_gnt == '0 || ready);

  a_free_or_owned :
  assert property (@(posedge i_clk) !i_rst_n || !ready || in_free == ~owned_r);

  a_free_once :
  assert property (@(posedge i_clk) !i_rst_n || !ready || repeated == '0);

  a_free_count :
  assert property (@(posedge i_clk) !i_rst_n || !ready || free_count == free_cells);

  // Invariants for the induction
  a_acc_range :
  assert property (@(posedge i_clk) !i_rst_n || u_free.acc_cnt_r <= 3'd4);

  a_pop_range :
  assert property (@(posedge i_clk) !i_rst_n || u_free.pop_cnt_r <= 4'd8 && (!u_free.rd_pend_r || u_free.pop_cnt_r <= 4'd4));

  a_words_range :
  assert property (@(posedge i_clk) !i_rst_n || u_free.words_r <= (PTR_W + 1)'(WORDS));

  a_words_ptr :
  assert property (@(posedge i_clk) !i_rst_n || u_free.init_r || PTR_W'(u_free.wr_ptr_r - u_free.rd_ptr_r) == PTR_W'(u_free.words_r));

  a_pend_data :
  assert property (@(posedge i_clk) !i_rst_n || !u_free.rd_pend_r || pend_ok);

  a_held :
  assert property (@(posedge i_clk) !i_rst_n || !held_twice && !held_free);

  a_init :
  assert property (@(posedge i_clk) !i_rst_n || !u_free.init_r || (int'(u_free.init_cnt_r) < (CELLS - PRE) / 4 && ret_req_r == '0 &&
                                                        u_free.rd_ptr_r == '0 && u_free.wr_ptr_r == '0 &&
                                                        u_free.words_r == '0 && u_free.acc_cnt_r == '0 &&
                                                        u_free.pop_cnt_r == '0 && !u_free.rd_pend_r &&
                                                        owned_r == CELLS'((1 << PRE) - 1)));

  // ===========================================================================
  // Concurrent forms for the simulator
  // ===========================================================================

`ifndef FORMAL
  s_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (alloc_gnt != '0) |-> ready && !owned_r[alloc_id]);

  s_alloc_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_two |-> !owned_r[alloc_id2] && alloc_id2 != alloc_id);

  s_free_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ready |-> in_free == ~owned_r && repeated == '0 && free_count == free_cells);

  s_words_ptr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !u_free.init_r |-> PTR_W'(u_free.wr_ptr_r - u_free.rd_ptr_r) == PTR_W'(u_free.words_r));

  s_pend_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_free.rd_pend_r |-> pend_ok);

  s_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !held_twice && !held_free);

  // Filling ends with the first word ready to read and the pre-allocated
  // cells held
  s_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $fell(u_free.init_r) |-> owned_r == CELLS'((1 << PRE) - 1) && u_free.words_r == (PTR_W + 1)'((CELLS - PRE) / 4));
`endif

  // ===========================================================================
  // Covers
  // ===========================================================================

  // A returned cell goes to the accumulator, and the pop buffer fills only
  // from the RAM, so a returned cell handed out of the pop buffer has passed
  // through a RAM word
  logic [CELLS-1:0] returned_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      returned_r <= '0;
    end else begin
      for (int r = 0; r < NRET; r++) begin
        if (ret_gnt[r]) begin
          returned_r[ret_id_r[r]] <= 1'b1;
        end
      end
    end
  end

  c_pair :
  cover property (@(posedge i_clk) i_rst_n && take_two);

  c_reuse_acc :
  cover property (@(posedge i_clk) i_rst_n && alloc_gnt != '0 && !u_free.from_pop && returned_r[alloc_id]);

  c_empty :
  cover property (@(posedge i_clk) i_rst_n && ready && free_count == '0);

  c_reuse_ram :
  cover property (@(posedge i_clk) i_rst_n && alloc_gnt != '0 && u_free.from_pop && returned_r[alloc_id]);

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
