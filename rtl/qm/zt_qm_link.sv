// =============================================================================
// zt_qm_link.sv : cell link RAM and chain walker
// =============================================================================

module zt_qm_link
  import zt_pkg::*;
  import zt_qm_pkg::*;
#(
    parameter int NUM_BPORTS = zt_pkg::NUM_BPORTS,
    parameter int NUM_CELLS  = zt_pkg::NUM_CELLS,
    parameter int CELL_W     = zt_pkg::CELL_W,
    parameter int NUM_REQ    = zt_qm_pkg::NUM_REQ,
    parameter int NUM_JOB    = NUM_REQ,
    parameter int JOB_DEPTH  = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Link writes from the writers
    input  logic [NUM_BPORTS-1:0]             i_wr_req,
    input  logic [NUM_BPORTS-1:0][CELL_W-1:0] i_wr_addr,
    input  logic [NUM_BPORTS-1:0][CELL_W-1:0] i_wr_data,
    output logic [NUM_BPORTS-1:0]             o_wr_gnt,

    // Link reads from the readers, data one cycle after the grant
    input  logic [NUM_BPORTS-1:0]             i_rd_req,
    input  logic [NUM_BPORTS-1:0][CELL_W-1:0] i_rd_addr,
    output logic [NUM_BPORTS-1:0]             o_rd_gnt,
    output logic [    CELL_W-1:0]             o_rd_data,

    // Chains to free, each with the class of the queue that is charged for it
    input  job_t [NUM_JOB-1:0]           i_job,
    input  logic [NUM_JOB-1:0][TC_W-1:0] i_job_tc,
    output logic [NUM_JOB-1:0]           o_job_gnt,

    // Chain fully returned, with its requester and class
    output walk_rel_t o_walk_rel,

    // Cells walked back to the free list
    output logic              o_ret_req,
    output logic [CELL_W-1:0] o_ret_id,
    input  logic              i_ret_gnt
);

  localparam int JOB_PTR_W = $clog2(JOB_DEPTH);
  localparam int SRC_W = $clog2(NUM_JOB);

  // ===========================================================================
  // Link RAM access
  // ===========================================================================

  logic [NUM_REQ-1:0] port_req;
  logic [NUM_REQ-1:0] port_gnt;
  logic               walk_rd;
  logic               ram_en;
  logic               ram_we;
  logic [ CELL_W-1:0] ram_addr;
  logic [ CELL_W-1:0] ram_wdata;
  logic [ CELL_W-1:0] ram_rdata;

  logic               act_r;
  logic [ CELL_W-1:0] cell_r;
  logic [NCELL_W-1:0] left_r;
  logic               fetched_r;
  logic               walk_pend_r;
  logic [ CELL_W-1:0] next_r;

  assign port_req = {i_rd_req, i_wr_req};

  zt_qm_rr #(
      .N(NUM_REQ)
  ) u_rr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_req  (port_req),
      .o_gnt  (port_gnt)
  );

  assign o_wr_gnt = port_gnt[NUM_BPORTS-1:0];
  assign o_rd_gnt = port_gnt[NUM_REQ-1:NUM_BPORTS];

  // The walker reads the link of a cell before that cell goes back
  assign walk_rd  = !(|port_req) && act_r && (left_r > NCELL_W'(1)) && !fetched_r && !walk_pend_r;

  always_comb begin
    ram_en    = (|port_gnt) || walk_rd;
    ram_we    = |o_wr_gnt;
    ram_addr  = walk_rd ? cell_r : '0;
    ram_wdata = '0;
    for (int i = 0; i < NUM_BPORTS; i++) begin
      if (o_wr_gnt[i]) begin
        ram_addr  = ram_addr | i_wr_addr[i];
        ram_wdata = ram_wdata | i_wr_data[i];
      end
      if (o_rd_gnt[i]) begin
        ram_addr = ram_addr | i_rd_addr[i];
      end
    end
  end

  zt_ram_sp #(
      .DEPTH(NUM_CELLS),
      .WIDTH(CELL_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .i_wmask({CELL_W{1'b1}}),
      .o_rdata(ram_rdata)
  );

  assign o_rd_data = ram_rdata;

  // ===========================================================================
  // Job FIFO
  // ===========================================================================

  logic [  NUM_JOB-1:0]            job_req;
  job_t [JOB_DEPTH-1:0]            fifo_r;
  logic [JOB_DEPTH-1:0][SRC_W-1:0] fifo_src_r;
  logic [JOB_DEPTH-1:0][ TC_W-1:0] fifo_tc_r;
  logic [JOB_PTR_W-1:0] wr_ptr_r;
  logic [JOB_PTR_W-1:0] rd_ptr_r;
  logic [  JOB_PTR_W:0] count_r;
  logic                 full;
  logic                 push;
  logic                 pop;
  job_t                 push_job;
  logic [    SRC_W-1:0] push_src;
  logic [     TC_W-1:0] push_tc;

  always_comb begin
    for (int i = 0; i < NUM_JOB; i++) begin
      job_req[i] = i_job[i].valid;
    end
  end

  assign full = (count_r == (JOB_PTR_W + 1)'(JOB_DEPTH));

  zt_qm_rr #(
      .N(NUM_JOB)
  ) u_job_rr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (!full),
      .i_req  (job_req),
      .o_gnt  (o_job_gnt)
  );

  always_comb begin
    push_job = '0;
    push_src = '0;
    push_tc  = '0;
    for (int i = 0; i < NUM_JOB; i++) begin
      if (o_job_gnt[i]) begin
        push_job = push_job | i_job[i];
        push_src = push_src | SRC_W'(i);
        push_tc  = push_tc | i_job_tc[i];
      end
    end
    push = |o_job_gnt;
  end


  // ===========================================================================
  // Walker
  // ===========================================================================

  logic               advance;
  logic [  SRC_W-1:0] src_r;
  logic [   TC_W-1:0] tc_r;
  logic [NCELL_W-1:0] cells_r;

  assign o_ret_req = act_r && ((left_r == NCELL_W'(1)) || fetched_r);
  assign o_ret_id  = cell_r;
  assign advance   = o_ret_req && i_ret_gnt;
  assign pop       = (count_r != '0) && (!act_r || (advance && (left_r == NCELL_W'(1))));

  // The charge of a chain is released once its last cell is back
  always_comb begin
    o_walk_rel       = '0;
    o_walk_rel.valid = advance && (left_r == NCELL_W'(1));
    o_walk_rel.port  = PORT_W'(src_r);
    o_walk_rel.tc    = tc_r;
    o_walk_rel.cells = cells_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fifo_r      <= '0;
      fifo_src_r  <= '0;
      fifo_tc_r   <= '0;
      src_r       <= '0;
      tc_r        <= '0;
      cells_r     <= '0;
      wr_ptr_r    <= '0;
      rd_ptr_r    <= '0;
      count_r     <= '0;
      act_r       <= 1'b0;
      cell_r      <= '0;
      left_r      <= '0;
      fetched_r   <= 1'b0;
      walk_pend_r <= 1'b0;
      next_r      <= '0;
    end else begin
      if (push) begin
        fifo_r[wr_ptr_r]     <= push_job;
        fifo_src_r[wr_ptr_r] <= push_src;
        fifo_tc_r[wr_ptr_r]  <= push_tc;
        wr_ptr_r         <= wr_ptr_r + JOB_PTR_W'(1);
      end
      if (pop) begin
        rd_ptr_r <= rd_ptr_r + JOB_PTR_W'(1);
      end
      count_r <= count_r + (JOB_PTR_W + 1)'(push) - (JOB_PTR_W + 1)'(pop);

      walk_pend_r <= walk_rd;
      if (walk_pend_r) begin
        next_r    <= ram_rdata;
        fetched_r <= 1'b1;
      end

      if (pop) begin
        act_r     <= 1'b1;
        cell_r    <= fifo_r[rd_ptr_r].head;
        left_r    <= fifo_r[rd_ptr_r].cells;
        cells_r   <= fifo_r[rd_ptr_r].cells;
        src_r     <= fifo_src_r[rd_ptr_r];
        tc_r      <= fifo_tc_r[rd_ptr_r];
        fetched_r <= 1'b0;
      end else if (advance) begin
        if (left_r == NCELL_W'(1)) begin
          act_r <= 1'b0;
        end else begin
          cell_r    <= next_r;
          left_r    <= left_r - NCELL_W'(1);
          fetched_r <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_ram_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({port_gnt, walk_rd}));

  a_job_cells :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> (push_job.cells != '0));

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= (JOB_PTR_W + 1)'(JOB_DEPTH));

  for (genvar i = 0; i < NUM_JOB; i++) begin : g_job
    a_job_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_job[i].valid && !o_job_gnt[i]) |=> (i_job[i].valid && $stable(
        i_job[i]
    )));
  end
`endif

endmodule
