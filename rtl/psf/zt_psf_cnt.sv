// =============================================================================
// zt_psf_cnt.sv : per-filter frame counters in two RAMs
// =============================================================================

module zt_psf_cnt
  import zt_pkg::*;
  import zt_psf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  cnt_evt_t                  i_dec_evt,
    output logic                      o_dec_full,
    input  cnt_evt_t [NUM_BPORTS-1:0] i_end_evt,

    /* verilator lint_off UNUSEDSIGNAL */

    // One command record serves every table, so some fields are not used here

    input tbl_cmd_t i_cmd,

    /* verilator lint_on UNUSEDSIGNAL */
    output tbl_done_t o_done,

    output logic o_init_done
);

  localparam int LANES = NUM_BPORTS;
  localparam int FIFO_D = 8;
  localparam int FIFO_A = $clog2(FIFO_D);
  localparam int QUEUE_D = 4;
  localparam int DEC_W = 4 * CNT_W;
  localparam int END_W = 2 * CNT_W;

  // ===========================================================================
  // Init walk
  // ===========================================================================

  logic            init_r;
  logic [SH_W-1:0] init_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_r     <= 1'b1;
      init_idx_r <= '0;
    end else if (init_r) begin
      init_idx_r <= init_idx_r + SH_W'(1);
      if (init_idx_r == SH_W'(NUM_STREAMS - 1)) begin
        init_r <= 1'b0;
      end
    end
  end

  assign o_init_done = !init_r;

  // ===========================================================================
  // Decision events, in order
  // ===========================================================================

  cnt_evt_t [FIFO_D-1:0] fifo_r;
  logic     [FIFO_A-1:0] rd_ptr_r;
  logic     [FIFO_A-1:0] wr_ptr_r;
  logic     [  FIFO_A:0] count_r;
  logic                  dec_pop;

  assign o_dec_full = (count_r >= (FIFO_A + 1)'(FIFO_D - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fifo_r   <= '0;
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (i_dec_evt.valid) begin
        fifo_r[wr_ptr_r] <= i_dec_evt;
        wr_ptr_r         <= wr_ptr_r + FIFO_A'(1);
      end
      if (dec_pop) begin
        rd_ptr_r <= rd_ptr_r + FIFO_A'(1);
      end
      count_r <= count_r + (FIFO_A + 1)'(i_dec_evt.valid) - (FIFO_A + 1)'(dec_pop);
    end
  end

  // ===========================================================================
  // End events, two per lane
  // ===========================================================================

  cnt_evt_t [ LANES-1:0][QUEUE_D-1:0] queue_r;
  logic     [ LANES-1:0]              end_pop;
  logic     [ LANES-1:0]              end_rr;
  logic     [ LANES-1:0]              end_deep;
  logic     [LANE_W-1:0]              end_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_r <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        cnt_evt_t [QUEUE_D-1:0] q;
        logic                   placed;
        q = queue_r[l];
        if (end_pop[l]) begin
          for (int k = 0; k < QUEUE_D - 1; k++) begin
            q[k] = q[k+1];
          end
          q[QUEUE_D-1] = '0;
        end
        placed = 1'b0;
        for (int k = 0; k < QUEUE_D; k++) begin
          if (i_end_evt[l].valid && !placed && !q[k].valid) begin
            q[k]   = i_end_evt[l];
            placed = 1'b1;
          end
        end
        queue_r[l] <= q;
      end
    end
  end

  // ===========================================================================
  // Read, then add and write, one update every two cycles per RAM
  // ===========================================================================

  logic                   cmd_a_r;
  logic                   cmd_b_r;
  logic                   cmd_clear_r;
  logic [ SH_W-1:0]       cmd_index_r;
  logic [      5:0][31:0] result_r;
  logic                   a_wr_r;
  logic                   a_cmd_r;
  logic [ SH_W-1:0]       a_sh_r;
  logic [      3:0]       a_inc_r;
  logic                   b_wr_r;
  logic                   b_cmd_r;
  logic [ SH_W-1:0]       b_sh_r;
  logic [      1:0]       b_inc_r;

  logic                   a_en;
  logic                   a_we;
  logic [ SH_W-1:0]       a_addr;
  logic [DEC_W-1:0]       a_wdata;
  logic [DEC_W-1:0]       a_rdata;
  logic                   b_en;
  logic                   b_we;
  logic [ SH_W-1:0]       b_addr;
  logic [END_W-1:0]       b_wdata;
  logic [END_W-1:0]       b_rdata;
  logic [ SH_W-1:0]       a_pick_sh;
  logic [      3:0]       a_pick_inc;
  logic [ SH_W-1:0]       b_pick_sh;
  logic [      1:0]       b_pick_inc;
  logic                   a_take_cmd;
  logic                   b_take_cmd;

  // A counter read and clear goes ahead of the decision events while fewer
  // than two wait. Decisions come at most one every three cycles and an
  // update takes two, so the queue then never holds more than three.
  always_comb begin
    a_pick_sh  = '0;
    a_pick_inc = '0;
    a_take_cmd = 1'b0;
    dec_pop    = 1'b0;
    if (!init_r && !a_wr_r) begin
      if (cmd_a_r && (count_r < (FIFO_A + 1)'(2))) begin
        a_take_cmd = 1'b1;
        a_pick_sh  = cmd_index_r;
      end else if (count_r != '0) begin
        a_pick_sh = fifo_r[rd_ptr_r].sh;
        a_pick_inc = {
          fifo_r[rd_ptr_r].red,
          fifo_r[rd_ptr_r].not_passing,
          fifo_r[rd_ptr_r].passing,
          fifo_r[rd_ptr_r].matching
        };
        dec_pop = 1'b1;
      end
    end

    // End events round robin over the lanes, ahead of a counter read while
    // a lane has two or more waiting
    b_pick_sh  = '0;
    b_pick_inc = '0;
    b_take_cmd = 1'b0;
    end_pop    = '0;
    if (!init_r && !b_wr_r) begin
      if (cmd_b_r && (end_deep == '0)) begin
        b_take_cmd = 1'b1;
        b_pick_sh  = cmd_index_r;
      end else begin
        end_pop = end_rr;
        for (int l = 0; l < LANES; l++) begin
          if (end_rr[l]) begin
            b_pick_sh  = queue_r[l][0].sh;
            b_pick_inc = {queue_r[l][0].not_passing_sdu, queue_r[l][0].passing_sdu};
          end
        end
      end
    end
  end

  // Lane after the last one served, then onwards
  always_comb begin
    logic found;
    end_rr = '0;
    found  = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      end_deep[l] = queue_r[l][1].valid;
    end
    for (int step = 1; step <= LANES; step++) begin
      logic [LANE_W:0] lane;
      lane = (LANE_W + 1)'(end_last_r) + (LANE_W + 1)'(step);
      if (lane >= (LANE_W + 1)'(LANES)) begin
        lane = lane - (LANE_W + 1)'(LANES);
      end
      for (int l = 0; l < LANES; l++) begin
        if ((lane == (LANE_W + 1)'(l)) && queue_r[l][0].valid && !found) begin
          end_rr[l] = 1'b1;
          found     = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_last_r <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        if (end_pop[l]) begin
          end_last_r <= LANE_W'(l);
        end
      end
    end
  end

  function automatic logic [CNT_W-1:0] bump(input logic [CNT_W-1:0] value, input logic inc,
                                            input logic clear);
    return clear ? '0 : (value + CNT_W'(inc));
  endfunction

  always_comb begin
    logic [3:0][CNT_W-1:0] a_cnt;
    logic [1:0][CNT_W-1:0] b_cnt;
    logic                  clear;

    clear = cmd_clear_r;
    a_cnt = a_rdata;
    b_cnt = b_rdata;

    a_en    = init_r || a_wr_r || a_take_cmd || dec_pop;
    a_we    = init_r || a_wr_r;
    a_addr  = init_r ? init_idx_r : (a_wr_r ? a_sh_r : a_pick_sh);
    a_wdata = '0;
    if (a_wr_r) begin
      a_wdata = {
        bump(a_cnt[3], a_inc_r[3], a_cmd_r && clear),
        bump(a_cnt[2], a_inc_r[2], a_cmd_r && clear),
        bump(a_cnt[1], a_inc_r[1], a_cmd_r && clear),
        bump(a_cnt[0], a_inc_r[0], a_cmd_r && clear)
      };
    end

    b_en    = init_r || b_wr_r || b_take_cmd || (end_pop != '0);
    b_we    = init_r || b_wr_r;
    b_addr  = init_r ? init_idx_r : (b_wr_r ? b_sh_r : b_pick_sh);
    b_wdata = '0;
    if (b_wr_r) begin
      b_wdata = {
        bump(b_cnt[1], b_inc_r[1], b_cmd_r && clear), bump(b_cnt[0], b_inc_r[0], b_cmd_r && clear)
      };
    end
  end

  zt_ram_sp #(
      .DEPTH(NUM_STREAMS),
      .WIDTH(DEC_W)
  ) u_dec_ram (
      .i_clk  (i_clk),
      .i_en   (a_en),
      .i_we   (a_we),
      .i_addr (a_addr),
      .i_wdata(a_wdata),
      .i_wmask('1),
      .o_rdata(a_rdata)
  );

  zt_ram_sp #(
      .DEPTH(NUM_STREAMS),
      .WIDTH(END_W)
  ) u_end_ram (
      .i_clk  (i_clk),
      .i_en   (b_en),
      .i_we   (b_we),
      .i_addr (b_addr),
      .i_wdata(b_wdata),
      .i_wmask('1),
      .o_rdata(b_rdata)
  );

  // ===========================================================================
  // Command
  // ===========================================================================

  tbl_done_t done_r;
  logic      a_got_r;
  logic      b_got_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_a_r <= 1'b0;
      cmd_b_r <= 1'b0;
      cmd_clear_r <= 1'b0;
      cmd_index_r <= '0;
      result_r    <= '0;
      a_wr_r  <= 1'b0;
      a_cmd_r <= 1'b0;
      a_sh_r  <= '0;
      a_inc_r <= '0;
      b_wr_r  <= 1'b0;
      b_cmd_r <= 1'b0;
      b_sh_r  <= '0;
      b_inc_r <= '0;
      a_got_r <= 1'b0;
      b_got_r <= 1'b0;
      done_r  <= '0;
    end else begin
      a_wr_r  <= a_take_cmd || dec_pop;
      a_cmd_r <= a_take_cmd;
      a_sh_r  <= a_pick_sh;
      a_inc_r <= a_pick_inc;
      b_wr_r  <= b_take_cmd || (end_pop != '0);
      b_cmd_r <= b_take_cmd;
      b_sh_r  <= b_pick_sh;
      b_inc_r <= b_pick_inc;
      done_r  <= '0;

      if (i_cmd.valid) begin
        cmd_a_r <= 1'b1;
        cmd_b_r <= 1'b1;
        cmd_clear_r <= i_cmd.clear;
        cmd_index_r <= i_cmd.index;
        a_got_r <= 1'b0;
        b_got_r <= 1'b0;
      end
      if (a_take_cmd) begin
        cmd_a_r <= 1'b0;
      end
      if (b_take_cmd) begin
        cmd_b_r <= 1'b0;
      end
      if (a_wr_r && a_cmd_r) begin
        result_r[0] <= a_rdata[0+:CNT_W];
        result_r[1] <= a_rdata[CNT_W+:CNT_W];
        result_r[2] <= a_rdata[2*CNT_W+:CNT_W];
        result_r[5] <= a_rdata[3*CNT_W+:CNT_W];
        a_got_r     <= 1'b1;
      end
      if (b_wr_r && b_cmd_r) begin
        result_r[3] <= b_rdata[0+:CNT_W];
        result_r[4] <= b_rdata[CNT_W+:CNT_W];
        b_got_r     <= 1'b1;
      end
      if (a_got_r && b_got_r) begin
        a_got_r     <= 1'b0;
        b_got_r     <= 1'b0;
        done_r.done <= 1'b1;
        done_r.data <= result_r;
      end
    end
  end

  assign o_done = done_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dec_evt.valid |-> (count_r < (FIFO_A + 1)'(FIFO_D)) || dec_pop);

  for (genvar l = 0; l < LANES; l++) begin : g_check
    a_queue_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_end_evt[l].valid |-> !queue_r[l][QUEUE_D-1].valid);
  end

  a_cmd_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cmd.valid |-> !cmd_a_r && !cmd_b_r && !a_got_r && !b_got_r);
`endif

endmodule
