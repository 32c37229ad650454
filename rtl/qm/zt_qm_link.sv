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

    // Chains to free, writers first then readers
    input  job_t [NUM_REQ-1:0] i_job,
    output logic [NUM_REQ-1:0] o_job_gnt,
    output logic               o_job_push,
    output logic [NCELL_W-1:0] o_job_cells,

    // Cells walked back to the free list
    output logic              o_ret_req,
    output logic [CELL_W-1:0] o_ret_id,
    input  logic              i_ret_gnt
);

  localparam int JOB_PTR_W = $clog2(JOB_DEPTH);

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

  logic [  NUM_REQ-1:0] job_req;
  job_t [JOB_DEPTH-1:0] fifo_r;
  logic [JOB_PTR_W-1:0] wr_ptr_r;
  logic [JOB_PTR_W-1:0] rd_ptr_r;
  logic [  JOB_PTR_W:0] count_r;
  logic                 full;
  logic                 push;
  logic                 pop;
  job_t                 push_job;

  always_comb begin
    for (int i = 0; i < NUM_REQ; i++) begin
      job_req[i] = i_job[i].valid;
    end
  end

  assign full = (count_r == (JOB_PTR_W + 1)'(JOB_DEPTH));

  zt_qm_rr #(
      .N(NUM_REQ)
  ) u_job_rr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (!full),
      .i_req  (job_req),
      .o_gnt  (o_job_gnt)
  );

  always_comb begin
    push_job = '0;
    for (int i = 0; i < NUM_REQ; i++) begin
      if (o_job_gnt[i]) begin
        push_job = push_job | i_job[i];
      end
    end
    push = |o_job_gnt;
  end

  assign o_job_push  = push;
  assign o_job_cells = push_job.cells;

  // ===========================================================================
  // Walker
  // ===========================================================================

  logic advance;

  assign o_ret_req = act_r && ((left_r == NCELL_W'(1)) || fetched_r);
  assign o_ret_id  = cell_r;
  assign advance   = o_ret_req && i_ret_gnt;
  assign pop       = (count_r != '0) && (!act_r || (advance && (left_r == NCELL_W'(1))));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fifo_r      <= '0;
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
        fifo_r[wr_ptr_r] <= push_job;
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

  for (genvar i = 0; i < NUM_REQ; i++) begin : g_job
    a_job_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_job[i].valid && !o_job_gnt[i]) |=> (i_job[i].valid && $stable(
        i_job[i]
    )));
  end
`endif

endmodule
