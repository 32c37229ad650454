// =============================================================================
// zt_csr_win.sv : requests to the unit register windows
// =============================================================================

module zt_csr_win
  import zt_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_decode,
    input  logic     [       15:0] i_addr,
    input  logic                   i_write,
    input  logic     [       31:0] i_wdata,
    input  logic     [        3:0] i_strb,
    input  logic                   i_done,
    output logic                   o_hit,
    output logic                   o_answer,
    output logic     [       31:0] o_rdata,
    output logic                   o_err,
    output reg_req_t [NUM_WIN-1:0] o_reg_req,
    input  reg_rsp_t [NUM_WIN-1:0] i_reg_rsp
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam logic [3:0] A_WIN_PAGE = 4'h2;
  localparam int WIN_IDX_W = $clog2(NUM_WIN);
  localparam int WIN_WAIT_W = 5;
  localparam logic [WIN_WAIT_W-1:0] WIN_LAST_WAIT = '1;

  // ===========================================================================
  // Decode
  // ===========================================================================

  logic [          3:0] win_page;
  logic                 is_win;
  logic [WIN_IDX_W-1:0] win_idx;

  assign win_page = i_addr[15:12];
  assign is_win   = i_addr[1:0] == 2'b00 && win_page >= A_WIN_PAGE &&
                    win_page < A_WIN_PAGE + 4'(NUM_WIN);
  assign win_idx = WIN_IDX_W'(win_page - A_WIN_PAGE);
  assign o_hit = is_win;

  // ===========================================================================
  // Requests and answers
  // ===========================================================================

  reg_req_t [   NUM_WIN-1:0] reg_req_r;
  logic                      win_sel_r;
  logic     [ WIN_IDX_W-1:0] win_idx_r;
  logic     [WIN_WAIT_W-1:0] win_wait_r;
  logic                      win_done_r;
  logic                      win_ready;
  logic                      win_timeout;
  reg_rsp_t                  win_rsp;
  logic                      win_write;

  // The answering window is picked by comparing its index with each window
  // in turn, so that the index never reads past the last window
  always_comb begin
    win_rsp   = '0;
    win_write = 1'b0;
    for (int w = 0; w < NUM_WIN; w++) begin
      if (win_idx_r == WIN_IDX_W'(w)) begin
        win_rsp   = i_reg_rsp[w];
        win_write = reg_req_r[w].write;
      end
    end
  end

  assign win_ready   = win_rsp.ready;
  assign win_timeout = win_wait_r == WIN_LAST_WAIT;

  // The request leaves from flops in the cycle after the decode. A unit that
  // has not answered after 32 cycles ends the transfer with PSLVERR, and a
  // late answer is dropped.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reg_req_r  <= '0;
      win_sel_r  <= 1'b0;
      win_idx_r  <= '0;
      win_wait_r <= '0;
      win_done_r <= 1'b0;
    end else begin
      for (int w = 0; w < NUM_WIN; w++) begin
        reg_req_r[w].valid <= i_decode && is_win && win_idx == WIN_IDX_W'(w);
        if (i_decode && is_win) begin
          reg_req_r[w].write <= i_write;
          reg_req_r[w].addr  <= i_addr[11:0];
          reg_req_r[w].wdata <= i_write ? i_wdata : '0;
          reg_req_r[w].strb  <= i_write ? i_strb : '0;
        end
      end

      if (i_decode) begin
        win_sel_r  <= is_win;
        win_idx_r  <= win_idx;
        win_wait_r <= '0;
      end else if (win_sel_r && i_done) begin
        win_sel_r  <= 1'b0;
        win_done_r <= 1'b0;
      end else if (win_sel_r && !win_done_r) begin
        win_wait_r <= win_wait_r + WIN_WAIT_W'(1);
        if (win_ready || win_timeout) begin
          win_done_r <= 1'b1;
        end
      end
    end
  end

  assign o_reg_req = reg_req_r;
  assign o_answer  = win_sel_r && !win_done_r && (win_ready || win_timeout);
  assign o_rdata   = (!win_ready || win_write || win_rsp.err) ? '0 : win_rsp.rdata;
  assign o_err     = !win_ready || win_rsp.err;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS

  // Window requests one at a time, answered only while outstanding
  logic [NUM_WIN-1:0] req_valid;

  always_comb begin
    for (int w = 0; w < NUM_WIN; w++) begin
      req_valid[w] = reg_req_r[w].valid;
    end
  end

  a_win_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(req_valid));
  for (genvar w = 0; w < NUM_WIN; w++) begin : g_win_check
    a_win_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_reg_rsp[w].ready |-> (win_sel_r && !win_done_r && win_idx_r == WIN_IDX_W'(w)));
  end
  a_win_timeout :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (win_sel_r && !win_done_r && win_timeout) |=> win_done_r);

`endif

endmodule
