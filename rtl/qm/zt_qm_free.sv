// =============================================================================
// zt_qm_free.sv : free cell FIFO, four cell ids per RAM word
// =============================================================================

module zt_qm_free
  import zt_pkg::*;
  import zt_qm_pkg::*;
#(
    parameter int NUM_BPORTS = zt_pkg::NUM_BPORTS,
    parameter int NUM_CELLS  = zt_pkg::NUM_CELLS,
    parameter int CELL_W     = zt_pkg::CELL_W,
    parameter int PRE_CELLS  = zt_qm_pkg::PRE_CELLS,
    parameter int FREE_WORDS = zt_qm_pkg::FREE_WORDS,
    parameter int FREE_PTR_W = zt_qm_pkg::FREE_PTR_W,
    parameter int NUM_RET    = NUM_BPORTS + 1
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_ready,

    // Allocation to the writers
    input  logic [NUM_BPORTS-1:0] i_alloc_req,
    input  logic [NUM_BPORTS-1:0] i_alloc_pair,
    output logic [NUM_BPORTS-1:0] o_alloc_gnt,
    output logic [    CELL_W-1:0] o_alloc_id,
    output logic [    CELL_W-1:0] o_alloc_id2,
    output logic                  o_alloc_two,

    // Returned cells
    input  logic [NUM_RET-1:0]             i_ret_req,
    input  logic [NUM_RET-1:0][CELL_W-1:0] i_ret_id,
    output logic [NUM_RET-1:0]             o_ret_gnt,

    output logic [CELL_W:0] o_free_count
);

  localparam int IDS = 4;
  localparam int POP_IDS = 2 * IDS;
  localparam int POP_W = $clog2(POP_IDS + 1);
  localparam int FREE_W = IDS * CELL_W;
  localparam int INIT_FULL = (NUM_CELLS - PRE_CELLS) / IDS;
  localparam int INIT_REST = (NUM_CELLS - PRE_CELLS) - INIT_FULL * IDS;

  // ===========================================================================
  // State
  // ===========================================================================

  logic                              init_r;
  logic [FREE_PTR_W-1:0]             init_cnt_r;
  logic [FREE_PTR_W-1:0]             wr_ptr_r;
  logic [FREE_PTR_W-1:0]             rd_ptr_r;
  logic [  FREE_PTR_W:0]             words_r;
  logic                              rd_pend_r;
  logic [       IDS-1:0][CELL_W-1:0] acc_r;
  logic [           2:0]             acc_cnt_r;
  logic [   POP_IDS-1:0][CELL_W-1:0] pop_r;
  logic [     POP_W-1:0]             pop_cnt_r;

  logic [    FREE_W-1:0]             ram_rdata;
  logic                              ram_en;
  logic                              ram_we;
  logic [FREE_PTR_W-1:0]             ram_addr;
  logic [    FREE_W-1:0]             ram_wdata;

  logic                              do_write;
  logic                              do_read;
  logic                              from_pop;
  logic                              from_acc;
  logic                              can_pop;
  logic                              take_two;
  logic                              ret_v;
  logic [    CELL_W-1:0]             ret_id;

  // ===========================================================================
  // RAM schedule
  // ===========================================================================

  always_comb begin
    do_write  = !init_r && (acc_cnt_r == 3'(IDS));
    do_read   = !init_r && !do_write && !rd_pend_r && (pop_cnt_r <= POP_W'(IDS)) &&
                (words_r != '0);
    ram_en    = init_r || do_write || do_read;
    ram_we    = init_r || do_write;
    ram_addr  = init_r ? init_cnt_r : (do_write ? wr_ptr_r : rd_ptr_r);
    ram_wdata = acc_r;
    if (init_r) begin
      for (int k = 0; k < IDS; k++) begin
        ram_wdata[k*CELL_W+:CELL_W] = CELL_W'(PRE_CELLS + IDS * int'(init_cnt_r) + k);
      end
    end
  end

  zt_ram_sp #(
      .DEPTH(FREE_WORDS),
      .WIDTH(FREE_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .i_wmask({FREE_W{1'b1}}),
      .o_rdata(ram_rdata)
  );

  // ===========================================================================
  // Allocation
  // ===========================================================================

  // A writer that has handed two of its cells to a frame takes two at once,
  // so nine ports ending frames together are refilled within the gap. The
  // accumulator is handed out directly only when the RAM is empty, so the
  // last few free cells never sit out of reach.
  always_comb begin
    from_pop = (pop_cnt_r != '0);
    from_acc    = !from_pop && !rd_pend_r && (words_r == '0) &&
                  (acc_cnt_r != '0) && (acc_cnt_r != 3'(IDS));
    can_pop = !init_r && (from_pop || from_acc);
    o_alloc_id = from_pop ? pop_r[0] : acc_r[2'(acc_cnt_r-3'd1)];
    o_alloc_id2 = pop_r[1];
    o_alloc_two = (pop_cnt_r >= POP_W'(2));
    take_two = |(o_alloc_gnt & i_alloc_pair) && o_alloc_two;
  end

  // Plain round robin, so every writer owed cells is served within
  // NUM_BPORTS grants
  zt_qm_rr #(
      .N(NUM_BPORTS)
  ) u_alloc_rr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (can_pop),
      .i_req  (i_alloc_req),
      .o_gnt  (o_alloc_gnt)
  );

  // ===========================================================================
  // Returns
  // ===========================================================================

  zt_qm_rr #(
      .N(NUM_RET)
  ) u_ret_rr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (!init_r),
      .i_req  (i_ret_req),
      .o_gnt  (o_ret_gnt)
  );

  always_comb begin
    ret_v  = |o_ret_gnt;
    ret_id = '0;
    for (int i = 0; i < NUM_RET; i++) begin
      if (o_ret_gnt[i]) begin
        ret_id = ret_id | i_ret_id[i];
      end
    end
  end

  // ===========================================================================
  // Pointers
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_r     <= 1'b1;
      init_cnt_r <= '0;
      wr_ptr_r   <= '0;
      rd_ptr_r   <= '0;
      words_r    <= '0;
      rd_pend_r  <= 1'b0;
      acc_r      <= '0;
      acc_cnt_r  <= '0;
      pop_r      <= '0;
      pop_cnt_r  <= '0;
    end else if (init_r) begin
      init_cnt_r <= init_cnt_r + FREE_PTR_W'(1);
      if (int'(init_cnt_r) == INIT_FULL - 1) begin
        init_r   <= 1'b0;
        wr_ptr_r <= FREE_PTR_W'(INIT_FULL);
        words_r  <= (FREE_PTR_W + 1)'(INIT_FULL);
        for (int k = 0; k < INIT_REST; k++) begin
          acc_r[k] <= CELL_W'(PRE_CELLS + IDS * INIT_FULL + k);
        end
        acc_cnt_r <= 3'(INIT_REST);
      end
    end else begin
      logic [         2:0] acc_cnt;
      logic [FREE_PTR_W:0] words;

      acc_cnt = acc_cnt_r;
      words   = words_r;

      if (do_write) begin
        wr_ptr_r <= wr_ptr_r + FREE_PTR_W'(1);
        words   = words + 1'b1;
        acc_cnt = '0;
      end
      if (do_read) begin
        rd_ptr_r <= rd_ptr_r + FREE_PTR_W'(1);
        words = words - 1'b1;
        rd_pend_r <= 1'b1;
      end
      begin
        logic [POP_IDS-1:0][CELL_W-1:0] pop;
        logic [  POP_W-1:0]             pop_cnt;

        pop     = pop_r;
        pop_cnt = pop_cnt_r;
        if (|o_alloc_gnt) begin
          if (from_pop) begin
            if (take_two) begin
              pop     = pop >> (2 * CELL_W);
              pop_cnt = pop_cnt - POP_W'(2);
            end else begin
              pop     = pop >> CELL_W;
              pop_cnt = pop_cnt - POP_W'(1);
            end
          end else begin
            acc_cnt = acc_cnt - 3'd1;
          end
        end
        if (rd_pend_r) begin
          rd_pend_r <= 1'b0;
          for (int k = 0; k < IDS; k++) begin
            pop[int'(pop_cnt)+k] = ram_rdata[k*CELL_W+:CELL_W];
          end
          pop_cnt = pop_cnt + POP_W'(IDS);
        end
        pop_r     <= pop;
        pop_cnt_r <= pop_cnt;
      end

      if (ret_v) begin
        acc_r[acc_cnt[1:0]] <= ret_id;
        acc_cnt = acc_cnt + 3'd1;
      end

      acc_cnt_r <= acc_cnt;
      words_r   <= words;
    end
  end

  assign o_ready = !init_r;
  // A word on its way from the RAM to the pop buffer still counts as free
  assign o_free_count = {words_r, 2'b00} + (CELL_W+1)'(acc_cnt_r) + (CELL_W+1)'(pop_cnt_r) +
                        (rd_pend_r ? (CELL_W+1)'(IDS) : '0);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [NUM_CELLS-1:0] used_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r <= '0;
      for (int c = 0; c < PRE_CELLS; c++) begin
        used_r[c] <= 1'b1;
      end
    end else begin
      if (|o_alloc_gnt) begin
        used_r[o_alloc_id] <= 1'b1;
        if (take_two) begin
          used_r[o_alloc_id2] <= 1'b1;
        end
      end
      if (ret_v) begin
        used_r[ret_id] <= 1'b0;
      end
    end
  end

  a_no_double_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    |o_alloc_gnt |-> (!used_r[o_alloc_id] && (!take_two || !used_r[o_alloc_id2])));

  a_no_double_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ret_v |-> used_r[ret_id]);

  a_alloc_ret_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (ret_v && |o_alloc_gnt) |-> (ret_id != o_alloc_id) && (!take_two || ret_id != o_alloc_id2));

  a_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !init_r |-> (32'(o_free_count) + 32'($countones(
      used_r
  )) == NUM_CELLS));

  a_words_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    words_r <= (FREE_PTR_W+1)'(FREE_WORDS));
`endif

endmodule
