// =============================================================================
// zt_qm_stage.sv : ingress writer's staged words on their way to the banks
// =============================================================================

module zt_qm_stage
  import zt_pkg::*;
  import zt_qm_pkg::*;
#(
    parameter  int PORT  = 0,
    parameter  int STAGE = STAGE_WORDS,
    localparam int CNT_W = $clog2(STAGE + 1)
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

    // Link write still waiting, and the cell it links to
    input logic              i_link_busy,
    input logic [CELL_W-1:0] i_link_cell,

    // Bank writes, one request per bank
    output bank_req_t [NUM_BANKS-1:0]             o_bank_req,
    output logic      [NUM_BANKS-1:0][WORD_W-1:0] o_bank_data,
    input  logic      [NUM_BANKS-1:0]             i_bank_gnt,

    // Words written in order, of the frame being stored and of ended frames
    output logic [CNT_W-1:0] o_frame_written,
    output logic [CNT_W-1:0] o_end_written
);

  localparam int SLOT_W = $clog2(STAGE);

  // Owner of a staged word
  typedef enum logic [1:0] {
    OWN_FRAME = 2'd0,
    OWN_END   = 2'd1,
    OWN_RUNT  = 2'd2
  } own_e;

  // ===========================================================================
  // State
  // ===========================================================================

  logic [ STAGE-1:0][WORD_W-1:0] data_r;
  logic [ STAGE-1:0][CELL_W-1:0] cell_r;
  logic [ STAGE-1:0][BANK_W-1:0] bank_r;
  logic [ STAGE-1:0]             first_r;
  own_e [ STAGE-1:0]             own_r;
  logic [ STAGE-1:0]             valid_r;
  logic [ STAGE-1:0]             done_r;
  logic [SLOT_W-1:0]             head_r;
  logic [ CNT_W-1:0]             cnt_r;

  // Age of each slot, 0 for the oldest
  logic [ STAGE-1:0][SLOT_W-1:0] age;

  always_comb begin
    for (int i = 0; i < STAGE; i++) begin
      age[i] = SLOT_W'((i >= int'(head_r)) ? i - int'(head_r) : i + STAGE - int'(head_r));
    end
  end

  // ===========================================================================
  // Bank requests
  // ===========================================================================

  // Each bank serves the oldest waiting word for it, so a frame's words never
  // pass an older word of the same cell and bank.
  logic [    STAGE-1:0]            pend;
  logic [    STAGE-1:0]            ask;
  logic [    STAGE-1:0]            gnt;
  logic [NUM_BANKS-1:0][STAGE-1:0] on_bank;

  always_comb begin
    for (int i = 0; i < STAGE; i++) begin
      pend[i] = valid_r[i] && !done_r[i];
    end
    for (int i = 0; i < STAGE; i++) begin
      ask[i] = pend[i];
      for (int j = 0; j < STAGE; j++) begin
        if (j != i && pend[j] && (bank_r[j] == bank_r[i]) && (age[j] < age[i])) begin
          ask[i] = 1'b0;
        end
      end
      gnt[i] = ask[i] && i_bank_gnt[bank_r[i]];
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int i = 0; i < STAGE; i++) begin
        on_bank[b][i] = ask[i] && (bank_r[i] == BANK_W'(b));
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      o_bank_req[b]      = '0;
      o_bank_req[b].we   = 1'b1;
      o_bank_req[b].bank = BANK_W'(b);
      o_bank_data[b]     = '0;
      for (int i = 0; i < STAGE; i++) begin
        if (on_bank[b][i]) begin
          o_bank_req[b].valid = 1'b1;
          o_bank_req[b].addr  = o_bank_req[b].addr | cell_r[i];
          o_bank_data[b]      = o_bank_data[b] | data_r[i];
        end
      end
    end
  end

  // ===========================================================================
  // Words written in order
  // ===========================================================================

  // The first word of a cell counts as written only once the link into that
  // cell is written, so a reader that finds the word also finds the link. The
  // words of an ended runt that wait behind an earlier word at their bank are
  // dropped, because a runt is never read, but a request already shown stays
  // until it is granted.
  logic [STAGE-1:0] drop;
  logic [STAGE-1:0] finished;
  logic [STAGE-1:0] retire;

  always_comb begin
    for (int i = 0; i < STAGE; i++) begin
      drop[i] = pend[i] && !ask[i] && (own_r[i] == OWN_RUNT);
      finished[i] = valid_r[i] && (done_r[i] || gnt[i] || drop[i]) &&
                    !(first_r[i] && i_link_busy && (i_link_cell == cell_r[i]));
    end
  end

  always_comb begin
    logic [CNT_W-1:0] frame_n;
    logic [CNT_W-1:0] end_n;
    logic             run;

    retire  = '0;
    frame_n = '0;
    end_n   = '0;
    run     = 1'b1;
    for (int k = 0; k < STAGE; k++) begin
      logic [SLOT_W-1:0] slot;
      slot = SLOT_W'((int'(head_r) + k >= STAGE) ? int'(head_r) + k - STAGE : int'(head_r) + k);
      run  = run && finished[slot];
      if (run) begin
        retire[slot] = 1'b1;
        frame_n      = frame_n + CNT_W'(own_r[slot] == OWN_FRAME);
        end_n        = end_n + CNT_W'(own_r[slot] == OWN_END);
      end
    end
    o_frame_written = frame_n;
    o_end_written   = end_n;
  end

  // ===========================================================================
  // Queue
  // ===========================================================================

  logic [ CNT_W-1:0] ret_n;
  logic [SLOT_W-1:0] tail;
  logic              put;

  always_comb begin
    ret_n = '0;
    for (int i = 0; i < STAGE; i++) begin
      ret_n = ret_n + CNT_W'(retire[i]);
    end
    tail = SLOT_W'((int'(head_r) + int'(cnt_r) >= STAGE) ? int'(head_r) + int'(cnt_r) - STAGE :
                                                           int'(head_r) + int'(cnt_r));
  end

  // A runt's last word is never staged
  assign put = i_push && !(i_close && i_runt);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_r  <= '0;
      first_r <= '0;
      own_r   <= {STAGE{OWN_FRAME}};
      valid_r <= '0;
      done_r  <= '0;
      head_r  <= '0;
      cnt_r   <= '0;
    end else begin
      for (int i = 0; i < STAGE; i++) begin
        if (retire[i]) begin
          valid_r[i] <= 1'b0;
        end
        done_r[i] <= done_r[i] || gnt[i] || drop[i];
        if (i_close && valid_r[i] && (own_r[i] == OWN_FRAME)) begin
          own_r[i] <= i_runt ? OWN_RUNT : OWN_END;
        end
      end
      if (put) begin
        valid_r[tail] <= 1'b1;
        done_r[tail]  <= 1'b0;
        bank_r[tail]  <= bank_of(PORT_W'(PORT), (LEN_W - 4)'(i_push_widx));
        first_r[tail] <= (i_push_widx[1:0] == 2'd0) && (i_push_widx != '0);
        own_r[tail]   <= i_close ? OWN_END : OWN_FRAME;
      end
      head_r <= SLOT_W'((int'(head_r) + int'(ret_n) >= STAGE) ? int'(head_r) + int'(ret_n) - STAGE :
                                                               int'(head_r) + int'(ret_n));
      cnt_r <= cnt_r - ret_n + CNT_W'(put);
    end
  end

  // Words carry no control
  always_ff @(posedge i_clk) begin
    if (put) begin
      data_r[tail] <= i_push_data;
      cell_r[tail] <= i_push_cell;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_head_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(head_r) < STAGE);

  a_stage_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> (cnt_r < CNT_W'(STAGE) || ret_n != '0));

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    a_grant_asked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bank_gnt[b] |-> o_bank_req[b].valid);

    a_one_per_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(on_bank[b]));

    a_req_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_bank_req[b].valid && !i_bank_gnt[b]) |=> (o_bank_req[b].valid && $stable(
        o_bank_req[b]
    ) && $stable(
        o_bank_data[b]
    )));
  end

  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(cnt_r) == $countones(valid_r));
`endif

endmodule
