// =============================================================================
// zt_qm_rdq.sv : egress reader's bank reads and words in order
// =============================================================================

module zt_qm_rdq
  import zt_pkg::*;
  import zt_qm_pkg::*;
#(
    parameter  int DEPTH = RD_WORDS,
    localparam int CNT_W = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Word to read, or a word that needs no read
    input logic                  i_read,
    input logic                  i_put,
    input logic     [BANK_W-1:0] i_bank,
    input logic     [CELL_W-1:0] i_addr,
    input logic     [WIDX_W-1:0] i_widx,
    input eg_word_t              i_meta,
    input logic                  i_tag,

    // Reads still waiting for a cell, and for the frames of each tag
    input  logic [CELL_W-1:0] i_chk_cell,
    output logic              o_cell_busy,
    output logic [       1:0] o_tag_busy,

    // Bank reads, one request per bank, data one cycle after the grant
    output bank_req_t [NUM_BANKS-1:0]             o_bank_req,
    input  logic      [NUM_BANKS-1:0]             i_bank_gnt,
    input  logic      [NUM_BANKS-1:0][WORD_W-1:0] i_bank_rdata,

    // Words in order
    output logic     o_room,
    output logic     o_reading,
    output logic     o_has_sof,
    output logic     o_head_ok,
    output eg_word_t o_head,
    input  logic     i_pop
);

  localparam int SLOT_W = $clog2(DEPTH);

  // ===========================================================================
  // State
  // ===========================================================================

  eg_word_t [    DEPTH-1:0]             word_r;
  logic     [    DEPTH-1:0][BANK_W-1:0] bank_r;
  logic     [    DEPTH-1:0][CELL_W-1:0] addr_r;
  logic     [    DEPTH-1:0][WIDX_W-1:0] widx_r;
  logic     [    DEPTH-1:0]             tag_r;
  logic     [    DEPTH-1:0]             valid_r;
  logic     [    DEPTH-1:0]             asked_r;
  logic     [    DEPTH-1:0]             got_r;
  logic     [   SLOT_W-1:0]             head_r;
  logic     [    CNT_W-1:0]             cnt_r;
  logic     [NUM_BANKS-1:0]             land_r;
  logic     [NUM_BANKS-1:0][SLOT_W-1:0] land_slot_r;

  logic     [    DEPTH-1:0][SLOT_W-1:0] age;
  logic     [   SLOT_W-1:0]             tail;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      age[i] = SLOT_W'((i >= int'(head_r)) ? i - int'(head_r) : i + DEPTH - int'(head_r));
    end
    tail = SLOT_W'((int'(head_r) + int'(cnt_r) >= DEPTH) ? int'(head_r) + int'(cnt_r) - DEPTH :
                                                          int'(head_r) + int'(cnt_r));
  end

  // ===========================================================================
  // Bank requests
  // ===========================================================================

  // Each bank serves the oldest read waiting for it, and a frame's first word
  // asks with priority
  logic [    DEPTH-1:0]            ask;
  logic [NUM_BANKS-1:0][DEPTH-1:0] on_bank;
  logic [    DEPTH-1:0]            gnt;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      ask[i] = asked_r[i];
      for (int j = 0; j < DEPTH; j++) begin
        if (j != i && asked_r[j] && (bank_r[j] == bank_r[i]) && (age[j] < age[i])) begin
          ask[i] = 1'b0;
        end
      end
      gnt[i] = ask[i] && i_bank_gnt[bank_r[i]];
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int i = 0; i < DEPTH; i++) begin
        on_bank[b][i] = ask[i] && (bank_r[i] == BANK_W'(b));
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      o_bank_req[b]      = '0;
      o_bank_req[b].bank = BANK_W'(b);
      for (int i = 0; i < DEPTH; i++) begin
        if (on_bank[b][i]) begin
          o_bank_req[b].valid = 1'b1;
          o_bank_req[b].first = o_bank_req[b].first | word_r[i].sof;
          o_bank_req[b].addr  = o_bank_req[b].addr | addr_r[i];
        end
      end
    end
  end

  // ===========================================================================
  // Words in order
  // ===========================================================================

  always_comb begin
    o_room    = cnt_r < CNT_W'(DEPTH);
    o_reading = 1'b0;
    o_has_sof = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      o_reading = o_reading | (valid_r[i] && !got_r[i]);
      o_has_sof = o_has_sof | (valid_r[i] && word_r[i].sof);
    end
    o_cell_busy = 1'b0;
    o_tag_busy  = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (asked_r[i]) begin
        o_cell_busy = o_cell_busy | (addr_r[i] == i_chk_cell);
        o_tag_busy[tag_r[i]] = 1'b1;
      end
    end
    o_head_ok = valid_r[head_r] && got_r[head_r];
    o_head    = word_r[head_r];
  end

  // ===========================================================================
  // Slots
  // ===========================================================================

  logic pop;
  logic alloc;

  assign pop   = i_pop && o_head_ok;
  assign alloc = i_read || i_put;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r     <= '0;
      asked_r     <= '0;
      got_r       <= '0;
      bank_r      <= '0;
      widx_r      <= '0;
      tag_r       <= '0;
      head_r      <= '0;
      cnt_r       <= '0;
      land_r      <= '0;
      land_slot_r <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (gnt[i]) begin
          asked_r[i] <= 1'b0;
        end
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        land_r[b] <= 1'b0;
        for (int i = 0; i < DEPTH; i++) begin
          if (on_bank[b][i] && i_bank_gnt[b]) begin
            land_r[b]      <= 1'b1;
            land_slot_r[b] <= SLOT_W'(i);
          end
        end
        if (land_r[b]) begin
          got_r[land_slot_r[b]] <= 1'b1;
        end
      end
      if (pop) begin
        valid_r[head_r] <= 1'b0;
        got_r[head_r]   <= 1'b0;
        head_r          <= (int'(head_r) == DEPTH - 1) ? '0 : head_r + SLOT_W'(1);
      end
      if (alloc) begin
        valid_r[tail] <= 1'b1;
        asked_r[tail] <= i_read;
        got_r[tail]   <= i_put;
        bank_r[tail]  <= i_bank;
        widx_r[tail]  <= i_widx;
        tag_r[tail]   <= i_tag;
      end
      cnt_r <= cnt_r + CNT_W'(alloc) - CNT_W'(pop);
    end
  end

  // Words and addresses carry no control
  always_ff @(posedge i_clk) begin
    if (alloc) begin
      word_r[tail] <= i_meta;
      addr_r[tail] <= i_addr;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (land_r[b]) begin
        word_r[land_slot_r[b]].data <= i_bank_rdata[b];
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> o_room);

  a_one_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_read && i_put));

  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(cnt_r) == $countones(valid_r));

  // Words leave in frame order, the first word of a frame after the last of
  // the one before
  logic              last_eof_r;
  logic [WIDX_W-1:0] next_widx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_eof_r  <= 1'b1;
      next_widx_r <= '0;
    end else if (pop) begin
      last_eof_r  <= o_head.eof;
      next_widx_r <= widx_r[head_r] + WIDX_W'(1);
    end
  end

  a_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pop |-> (o_head.sof ? (last_eof_r && widx_r[head_r] == '0) :
                          (!last_eof_r && widx_r[head_r] == next_widx_r)));

  // Every read that found no earlier read of its bank waiting lands within
  // the bank's bound, so a word the writer has written is never late at the
  // head for a bank wait of its own
  logic [DEPTH-1:0]             behind_r;
  logic [DEPTH-1:0][WAIT_W-1:0] since_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      behind_r <= '0;
      since_r  <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (valid_r[i] && !got_r[i] && since_r[i] != '1) begin
          since_r[i] <= since_r[i] + WAIT_W'(1);
        end
      end
      if (alloc) begin
        behind_r[tail] <= 1'b0;
        since_r[tail]  <= '0;
        for (int j = 0; j < DEPTH; j++) begin
          if (asked_r[j] && !gnt[j] && (bank_r[j] == i_bank)) begin
            behind_r[tail] <= 1'b1;
          end
        end
      end
    end
  end

  for (genvar i = 0; i < DEPTH; i++) begin : g_slot
    a_lands :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (valid_r[i] && !got_r[i] && !behind_r[i]) |-> (since_r[i] <= WAIT_W'(WAIT_BOUND + 2)));
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    a_one_per_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(on_bank[b]));

    a_req_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_bank_req[b].valid && !i_bank_gnt[b]) |=> (o_bank_req[b].valid && $stable(
        o_bank_req[b]
    )));

    a_grant_asked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bank_gnt[b] |-> o_bank_req[b].valid);
  end
`endif

endmodule
