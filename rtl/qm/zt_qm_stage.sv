// =============================================================================
// zt_qm_stage.sv : ingress writer's staged words on their way to the banks
// =============================================================================

module zt_qm_stage
  import zt_pkg::*;
  import zt_qm_pkg::*;
#(
    parameter int PORT  = 0,
    parameter int STAGE = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    // Word of the frame being stored
    input logic              i_push,
    input logic [WORD_W-1:0] i_push_data,
    input logic [CELL_W-1:0] i_push_cell,
    input logic [WIDX_W-1:0] i_push_widx,

    // End of the frame being stored, and whether it takes a record
    input logic i_close,
    input logic i_runt,

    // Link write into the current cell still waiting
    input logic i_link_busy,

    // Bank write
    output bank_req_t              o_bank_req,
    output logic      [WORD_W-1:0] o_bank_data,
    input  logic                   i_bank_gnt,

    // Words written and words of ended frames still staged
    output logic o_frame_written,
    output logic o_end_written,
    output logic o_end_staged
);

  // Owner of a staged word
  typedef enum logic [1:0] {
    OWN_FRAME = 2'd0,
    OWN_END   = 2'd1,
    OWN_RUNT  = 2'd2
  } own_e;

  // ===========================================================================
  // State
  // ===========================================================================

  logic [STAGE-1:0][WORD_W-1:0] data_r;
  logic [STAGE-1:0][CELL_W-1:0] cell_r;
  logic [STAGE-1:0][WIDX_W-1:0] widx_r;
  own_e [STAGE-1:0]             own_r;
  logic [      1:0]             cnt_r;
  logic                         req_on_r;

  logic [STAGE-1:0][WORD_W-1:0] data_nxt;
  logic [STAGE-1:0][CELL_W-1:0] cell_nxt;
  logic [STAGE-1:0][WIDX_W-1:0] widx_nxt;
  own_e [STAGE-1:0]             own_nxt;
  logic [      1:0]             cnt_nxt;

  // ===========================================================================
  // Bank request
  // ===========================================================================

  logic                         head_first;
  logic                         bank_block;

  // The first word of a cell waits for the link into that cell, so a reader
  // that finds the word written also finds the link.
  assign head_first = (widx_r[0][1:0] == 2'd0) && (widx_r[0] != '0);
  assign bank_block = head_first && i_link_busy && !req_on_r;

  always_comb begin
    o_bank_req       = '0;
    o_bank_req.valid = (cnt_r != '0) && !bank_block;
    o_bank_req.first = 1'b0;
    o_bank_req.we    = 1'b1;
    o_bank_req.bank  = bank_of(PORT_W'(PORT), (LEN_W - 4)'(widx_r[0]));
    o_bank_req.addr  = cell_r[0];
    o_bank_data      = data_r[0];
  end

  assign o_frame_written = i_bank_gnt && (own_r[0] == OWN_FRAME);
  assign o_end_written   = i_bank_gnt && (own_r[0] == OWN_END);

  // The status waits until every staged word of its frame is written
  always_comb begin
    o_end_staged = 1'b0;
    for (int i = 0; i < STAGE; i++) begin
      if ((2'(i) < cnt_r) && (own_r[i] == OWN_END)) begin
        o_end_staged = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Queue
  // ===========================================================================

  always_comb begin
    data_nxt = data_r;
    cell_nxt = cell_r;
    widx_nxt = widx_r;
    own_nxt  = own_r;
    cnt_nxt  = cnt_r;

    // Bank write done
    if (i_bank_gnt) begin
      for (int i = 0; i < STAGE - 1; i++) begin
        data_nxt[i] = data_nxt[i+1];
        cell_nxt[i] = cell_nxt[i+1];
        widx_nxt[i] = widx_nxt[i+1];
        own_nxt[i]  = own_nxt[i+1];
      end
      cnt_nxt = cnt_nxt - 2'd1;
    end

    if (i_push) begin
      data_nxt[cnt_nxt] = i_push_data;
      cell_nxt[cnt_nxt] = i_push_cell;
      widx_nxt[cnt_nxt] = i_push_widx;
      own_nxt[cnt_nxt]  = OWN_FRAME;
      cnt_nxt           = cnt_nxt + 2'd1;
    end

    // A runt's words are written without being counted to any frame
    if (i_close) begin
      for (int i = 0; i < STAGE; i++) begin
        if (own_nxt[i] == OWN_FRAME) begin
          own_nxt[i] = i_runt ? OWN_RUNT : OWN_END;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_r   <= '0;
      cell_r   <= '0;
      widx_r   <= '0;
      own_r    <= {STAGE{OWN_FRAME}};
      cnt_r    <= '0;
      req_on_r <= 1'b0;
    end else begin
      data_r   <= data_nxt;
      cell_r   <= cell_nxt;
      widx_r   <= widx_nxt;
      own_r    <= own_nxt;
      cnt_r    <= cnt_nxt;
      req_on_r <= o_bank_req.valid && !i_bank_gnt;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_stage_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> (cnt_r < 2'(STAGE) || i_bank_gnt));

  a_grant_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bank_gnt |-> o_bank_req.valid);
`endif

endmodule
