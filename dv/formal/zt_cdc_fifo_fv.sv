// =============================================================================
// zt_cdc_fifo_fv.sv : order and integrity properties of the CDC FIFO
// =============================================================================

module zt_cdc_fifo_fv #(
    parameter int WIDTH = 4,
    parameter int DEPTH = 4
) (
    input logic i_wr_clk,
    input logic i_wr_rst_n,
    input logic i_wr_en,
    input logic i_rd_clk,
    input logic i_rd_rst_n,
    input logic i_rd_en
);

  localparam int RESET_MIN = 4;
  localparam int UP_BOUND = 32;
  localparam int PTR_W = $clog2(DEPTH) + 1;

  // ===========================================================================
  // Environment
  // ===========================================================================

  // Resets and enables come from flops of their own clock, so they change
  // only after that clock's edges. Both sides start in reset, and a reset
  // lasts at least four cycles of its own clock, as the specification
  // requires. The length counts the cycle in progress, so it starts from one.
  // After power-up either side may be reset alone at any time.
  logic       wr_rst_n_r;
  logic       wr_en_r;
  logic       rd_rst_n_r;
  logic       rd_en_r;
  logic [2:0] wr_rst_len_r;
  logic [2:0] rd_rst_len_r;
  logic       wr_up_r;
  logic       rd_up_r;
  logic [2:0] wr_sees_up_r;
  logic [2:0] rd_sees_up_r;

  // Start values of the environment only, for the proof and the simulation
  initial begin
    wr_rst_n_r   = 1'b0;
    rd_rst_n_r   = 1'b0;
    wr_rst_len_r = 3'd1;
    rd_rst_len_r = 3'd1;
    wr_up_r      = 1'b0;
    rd_up_r      = 1'b0;
    wr_sees_up_r = '0;
    rd_sees_up_r = '0;
  end

  always_ff @(posedge i_wr_clk) begin
    wr_rst_n_r <= i_wr_rst_n;
    wr_en_r    <= i_wr_en;
    wr_up_r    <= wr_up_r || wr_rst_len_r == 3'(RESET_MIN);
    wr_sees_up_r <= {wr_sees_up_r[1:0], rd_up_r};
    if (wr_rst_n_r) begin
      wr_rst_len_r <= 3'd1;
    end else if (wr_rst_len_r != 3'(RESET_MIN)) begin
      wr_rst_len_r <= wr_rst_len_r + 3'd1;
    end
  end

  always_ff @(posedge i_rd_clk) begin
    rd_rst_n_r <= i_rd_rst_n;
    rd_en_r    <= i_rd_en;
    rd_up_r    <= rd_up_r || rd_rst_len_r == 3'(RESET_MIN);
    rd_sees_up_r <= {rd_sees_up_r[1:0], wr_up_r};
    if (rd_rst_n_r) begin
      rd_rst_len_r <= 3'd1;
    end else if (rd_rst_len_r != 3'(RESET_MIN)) begin
      rd_rst_len_r <= rd_rst_len_r + 3'd1;
    end
  end

  m_wr_reset_len :
  assume property (@(posedge i_wr_clk) wr_rst_n_r || i_wr_rst_n == 1'b0 || wr_rst_len_r == 3'(RESET_MIN));

  m_rd_reset_len :
  assume property (@(posedge i_rd_clk) rd_rst_n_r || i_rd_rst_n == 1'b0 || rd_rst_len_r == 3'(RESET_MIN));

  // At power-up the two resets overlap, so neither side leaves reset before
  // the other has been reset for four of its cycles and four more of its
  // own have passed. The flag synchronizers hold no reset and are flushed
  // in that time.
  m_wr_power_up :
  assume property (@(posedge i_wr_clk) i_wr_rst_n == 1'b0 || wr_sees_up_r[2]);

  m_rd_power_up :
  assume property (@(posedge i_rd_clk) i_rd_rst_n == 1'b0 || rd_sees_up_r[2]);

  // The clocks are within a factor of two of each other. Each clock counts
  // its edges, and the other side samples the count on its own edges. The
  // difference is bounded on the edges of both clocks, so the two-bit counts
  // never wrap.
  logic [1:0] wr_edges_r;
  logic [1:0] rd_edges_r;
  logic [1:0] wr_edges_at_rd_r;
  logic [1:0] rd_edges_at_wr_r;

  initial begin
    wr_edges_r       = '0;
    rd_edges_r       = '0;
    wr_edges_at_rd_r = '0;
    rd_edges_at_wr_r = '0;
  end

  always_ff @(posedge i_wr_clk) begin
    wr_edges_r       <= wr_edges_r + 2'd1;
    rd_edges_at_wr_r <= rd_edges_r;
  end

  always_ff @(posedge i_rd_clk) begin
    rd_edges_r       <= rd_edges_r + 2'd1;
    wr_edges_at_rd_r <= wr_edges_r;
  end

  m_wr_ratio :
  assume property (@(posedge i_wr_clk) 2'(rd_edges_r - rd_edges_at_wr_r) <= 2'd2);

  m_rd_ratio :
  assume property (@(posedge i_rd_clk) 2'(wr_edges_r - wr_edges_at_rd_r) <= 2'd2);

  m_wr_ratio_bound :
  assume property (@(posedge i_rd_clk) 2'(rd_edges_r - rd_edges_at_wr_r) <= 2'd2);

  m_rd_ratio_bound :
  assume property (@(posedge i_wr_clk) 2'(wr_edges_r - wr_edges_at_rd_r) <= 2'd2);

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic [WIDTH-1:0] wr_seq_r;
  logic [WIDTH-1:0] rd_seq_r;
  logic [WIDTH-1:0] rd_data;
  logic             rd_valid;
  logic             wr_full;
  logic             wr_busy;
  logic             rd_busy;
  logic             wr_push;
  logic             rd_pop;

  zt_cdc_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_wr_clk  (i_wr_clk),
      .i_wr_rst_n(wr_rst_n_r),
      .i_wr_en   (wr_en_r && !wr_full),
      .i_wr_data (wr_seq_r),
      .o_wr_full (wr_full),
      .o_wr_busy (wr_busy),
      .i_rd_clk  (i_rd_clk),
      .i_rd_rst_n(rd_rst_n_r),
      .i_rd_en   (rd_en_r && rd_valid),
      .o_rd_data (rd_data),
      .o_rd_valid(rd_valid),
      .o_rd_busy (rd_busy)
  );

  // ===========================================================================
  // Sequence numbers
  // ===========================================================================

  // The enables are taken only when the FIFO can accept them, as every user
  // of the FIFO does. Every word written carries the count of words written
  // since the write side last left its hold, and the reader expects the same
  // count. A lost, repeated or reordered word, or a stale word across a reset
  // of either side, breaks the match.
  assign wr_push = wr_en_r && !wr_busy && !wr_full;
  assign rd_pop  = rd_en_r && rd_valid;

  always_ff @(posedge i_wr_clk) begin
    if (wr_busy) begin
      wr_seq_r <= '0;
    end else if (wr_push) begin
      wr_seq_r <= wr_seq_r + WIDTH'(1);
    end
  end

  always_ff @(posedge i_rd_clk) begin
    if (rd_busy) begin
      rd_seq_r <= '0;
    end else if (rd_pop) begin
      rd_seq_r <= rd_seq_r + WIDTH'(1);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  a_order :
  assert property (@(posedge i_rd_clk) !rd_pop || rd_data == rd_seq_r);

  a_valid_not_busy :
  assert property (@(posedge i_rd_clk) !(rd_valid && rd_busy));

  a_push_not_full :
  assert property (@(posedge i_wr_clk) !(wr_push && wr_full));

  // Gray pointers outside hold
  logic             wr_busy_last_r;
  logic             rd_busy_last_r;
  logic [PTR_W-1:0] wr_gray_last_r;
  logic [PTR_W-1:0] rd_gray_last_r;
  logic [PTR_W-1:0] wr_gray_change;
  logic [PTR_W-1:0] rd_gray_change;

  always_ff @(posedge i_wr_clk) begin
    wr_busy_last_r <= wr_busy;
    wr_gray_last_r <= u_fifo.wr_gray_r;
  end

  always_ff @(posedge i_rd_clk) begin
    rd_busy_last_r <= rd_busy;
    rd_gray_last_r <= u_fifo.rd_gray_r;
  end

  assign wr_gray_change = u_fifo.wr_gray_r ^ wr_gray_last_r;
  assign rd_gray_change = u_fifo.rd_gray_r ^ rd_gray_last_r;

  a_wr_gray_step :
  assert property (@(posedge i_wr_clk) wr_busy || wr_busy_last_r || (wr_gray_change & (wr_gray_change - PTR_W'(1))) == '0);

  a_rd_gray_step :
  assert property (@(posedge i_rd_clk) rd_busy || rd_busy_last_r || (rd_gray_change & (rd_gray_change - PTR_W'(1))) == '0);

  // Restart from power-up. The design's flops start free, as in a netlist
  // run from unknown state. Once both sides have left their power-up reset,
  // and while neither is reset again, each busy output falls within
  // UP_BOUND cycles of its own clock.
  logic       wr_released_r;
  logic       rd_released_r;
  logic       wr_reset_again_r;
  logic       rd_reset_again_r;
  logic [5:0] wr_up_count_r;
  logic [5:0] rd_up_count_r;
  logic       first_restart;

  initial begin
    wr_released_r    = 1'b0;
    rd_released_r    = 1'b0;
    wr_reset_again_r = 1'b0;
    rd_reset_again_r = 1'b0;
    wr_up_count_r    = '0;
    rd_up_count_r    = '0;
  end

  always_ff @(posedge i_wr_clk) begin
    wr_released_r    <= wr_released_r || wr_rst_n_r;
    wr_reset_again_r <= wr_reset_again_r || (wr_released_r && !wr_rst_n_r);
    if (wr_rst_n_r && rd_rst_n_r && wr_up_count_r != 6'(UP_BOUND)) begin
      wr_up_count_r <= wr_up_count_r + 6'd1;
    end
  end

  always_ff @(posedge i_rd_clk) begin
    rd_released_r    <= rd_released_r || rd_rst_n_r;
    rd_reset_again_r <= rd_reset_again_r || (rd_released_r && !rd_rst_n_r);
    if (wr_rst_n_r && rd_rst_n_r && rd_up_count_r != 6'(UP_BOUND)) begin
      rd_up_count_r <= rd_up_count_r + 6'd1;
    end
  end

  assign first_restart = !wr_reset_again_r && !rd_reset_again_r;

  a_wr_busy_falls :
  assert property (@(posedge i_wr_clk) !first_restart || wr_up_count_r != 6'(UP_BOUND) || !wr_busy);

  a_rd_busy_falls :
  assert property (@(posedge i_rd_clk) !first_restart || rd_up_count_r != 6'(UP_BOUND) || !rd_busy);

  // ===========================================================================
  // Concurrent forms for the simulator
  // ===========================================================================

`ifndef FORMAL
  s_order :
  assert property (@(posedge i_rd_clk) rd_pop |-> rd_data == rd_seq_r);

  s_valid_not_busy :
  assert property (@(posedge i_rd_clk) rd_busy |-> !rd_valid);

  s_push_not_full :
  assert property (@(posedge i_wr_clk) wr_push |-> !wr_full);

  s_wr_gray_step :
  assert property (@(posedge i_wr_clk) disable iff (wr_busy)
    !$past(wr_busy) |-> $countones(u_fifo.wr_gray_r ^ $past(u_fifo.wr_gray_r)) <= 1);

  s_rd_gray_step :
  assert property (@(posedge i_rd_clk) disable iff (rd_busy)
    !$past(rd_busy) |-> $countones(u_fifo.rd_gray_r ^ $past(u_fifo.rd_gray_r)) <= 1);

  s_wr_busy_falls :
  assert property (@(posedge i_wr_clk) (first_restart && wr_up_count_r == 6'(UP_BOUND)) |-> !wr_busy);

  s_rd_busy_falls :
  assert property (@(posedge i_rd_clk) (first_restart && rd_up_count_r == 6'(UP_BOUND)) |-> !rd_busy);
`endif

  // ===========================================================================
  // Covers
  // ===========================================================================

  // Traffic, then a hold of the read side for a reset of either side, then a
  // word read after the new exchange
  logic rd_traffic_r;
  logic rd_again_r;
  logic wr_full_seen_r;

  initial begin
    rd_traffic_r   = 1'b0;
    rd_again_r     = 1'b0;
    wr_full_seen_r = 1'b0;
  end

  always_ff @(posedge i_rd_clk) begin
    rd_traffic_r <= rd_traffic_r || rd_pop;
    rd_again_r   <= rd_again_r || (rd_traffic_r && rd_busy);
  end

  always_ff @(posedge i_wr_clk) begin
    wr_full_seen_r <= wr_full_seen_r || (wr_full && !wr_busy);
  end

  c_first_word :
  cover property (@(posedge i_rd_clk) rd_pop && first_restart);

  c_full :
  cover property (@(posedge i_wr_clk) wr_full && !wr_busy && first_restart);

  c_drained_after_full :
  cover property (@(posedge i_rd_clk) wr_full_seen_r && !rd_valid && !rd_busy && first_restart);

  // The deepest of these as an assertion that must fail. Its trace also
  // reaches the other two, because the FIFO was full and has been read empty
  // with no restart in between.
`ifdef FORMAL_WITNESS
  w_drained_after_full :
  assert property (@(posedge i_rd_clk) !(wr_full_seen_r && !rd_valid && !rd_busy && first_restart));
`endif

  c_restart_after_traffic :
  cover property (@(posedge i_rd_clk) rd_pop && rd_again_r);

`ifdef FORMAL_WITNESS_DEEP
  w_restart_after_traffic :
  assert property (@(posedge i_rd_clk) !(rd_pop && rd_again_r));
`endif

endmodule
