// =============================================================================
// zt_qm_desc.sv : frame descriptor RAMs written at start and decision
// =============================================================================

module zt_qm_desc
  import zt_pkg::*;
  import zt_qm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Start of frame, from the writers
    input  logic      [NUM_BPORTS-1:0]             i_sof_req,
    input  logic      [NUM_BPORTS-1:0][CELL_W-1:0] i_sof_id,
    input  desc_sof_t [NUM_BPORTS-1:0]             i_sof_data,
    output logic      [NUM_BPORTS-1:0]             o_sof_gnt,

    // Decision, always accepted and written within a cycle
    input logic                   i_dec_we,
    input logic      [CELL_W-1:0] i_dec_id,
    input desc_dec_t              i_dec_data,

    // Frame start reads, data one cycle after the grant
    input  logic      [NUM_BPORTS-1:0]             i_start_req,
    input  logic      [NUM_BPORTS-1:0][CELL_W-1:0] i_start_id,
    output logic      [NUM_BPORTS-1:0]             o_start_gnt,
    output desc_sof_t                              o_sof_q,
    output desc_dec_t                              o_dec_q
);

  // ===========================================================================
  // Arbitration
  // ===========================================================================

  logic                   rd_any;
  logic      [CELL_W-1:0] rd_id;
  logic                   sof_we;
  logic      [CELL_W-1:0] sof_id;
  desc_sof_t              sof_data;

  // Reads of both RAMs go together. Start records go ahead of the reads once
  // a record has been refused for SOF_DENY_LIMIT cycles in a row, so each
  // write is at most SOF_DENY_LIMIT cycles after the previous one and a
  // record waits at most SOF_WAIT_BOUND cycles whatever the readers do. Reads
  // keep their place otherwise, which keeps a first read off the cut-through
  // path.
  logic      [       1:0] deny_r;
  logic                   write_first;

  // A decision write that meets a read is held for one cycle and then goes
  // ahead of the reads. Decisions come at least three cycles apart, and the
  // descriptor of a frame is read no sooner than the cycle after its
  // decision, which then finds the held write done.
  logic                   hold_v_r;
  logic      [CELL_W-1:0] hold_id_r;
  desc_dec_t              hold_data_r;
  logic                   dec_wr;
  logic      [CELL_W-1:0] dec_wr_id;
  desc_dec_t              dec_wr_data;

  assign write_first = (deny_r >= 2'(SOF_DENY_LIMIT));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deny_r <= '0;
    end else if (sof_we || !(|i_sof_req)) begin
      deny_r <= '0;
    end else if (!write_first) begin
      deny_r <= deny_r + 2'd1;
    end
  end

  zt_qm_rr #(
      .N(NUM_BPORTS)
  ) u_start_rr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (!hold_v_r && !write_first),
      .i_req  (i_start_req),
      .o_gnt  (o_start_gnt)
  );

  zt_qm_rr #(
      .N(NUM_BPORTS)
  ) u_sof_rr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (!(|o_start_gnt)),
      .i_req  (i_sof_req),
      .o_gnt  (o_sof_gnt)
  );

  always_comb begin
    rd_any   = |o_start_gnt;
    rd_id    = '0;
    sof_we   = |o_sof_gnt;
    sof_id   = '0;
    sof_data = '0;
    for (int i = 0; i < NUM_BPORTS; i++) begin
      if (o_start_gnt[i]) begin
        rd_id = rd_id | i_start_id[i];
      end
      if (o_sof_gnt[i]) begin
        sof_id   = sof_id | i_sof_id[i];
        sof_data = sof_data | i_sof_data[i];
      end
    end
  end

  // ===========================================================================
  // Held decision write
  // ===========================================================================

  always_comb begin
    dec_wr      = hold_v_r || (i_dec_we && !rd_any);
    dec_wr_id   = hold_v_r ? hold_id_r : i_dec_id;
    dec_wr_data = hold_v_r ? hold_data_r : i_dec_data;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_v_r    <= 1'b0;
      hold_id_r   <= '0;
      hold_data_r <= '0;
    end else begin
      hold_v_r <= i_dec_we && rd_any;
      if (i_dec_we) begin
        hold_id_r   <= i_dec_id;
        hold_data_r <= i_dec_data;
      end
    end
  end

  // ===========================================================================
  // RAMs
  // ===========================================================================

  zt_ram_sp #(
      .DEPTH(NUM_CELLS),
      .WIDTH(SOF_W)
  ) u_sof_ram (
      .i_clk  (i_clk),
      .i_en   (rd_any || sof_we),
      .i_we   (!rd_any),
      .i_addr (rd_any ? rd_id : sof_id),
      .i_wdata(sof_data),
      .i_wmask({SOF_W{1'b1}}),
      .o_rdata(o_sof_q)
  );

  zt_ram_sp #(
      .DEPTH(NUM_CELLS),
      .WIDTH(DEC_W)
  ) u_dec_ram (
      .i_clk  (i_clk),
      .i_en   (rd_any || dec_wr),
      .i_we   (dec_wr),
      .i_addr (dec_wr ? dec_wr_id : rd_id),
      .i_wdata(dec_wr_data),
      .i_wmask({DEC_W{1'b1}}),
      .o_rdata(o_dec_q)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_write_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (write_first && (|i_sof_req)) |-> sof_we);

  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(rd_any && sof_we) && !(rd_any && dec_wr));

  a_hold_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_v_r |-> !i_dec_we && !rd_any);

  a_read_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_any && i_dec_we |-> (rd_id != i_dec_id));
`endif

endmodule
