// =============================================================================
// zt_qm_stage_fv.sv : writer stage against banks that grant within the bound
// =============================================================================

module zt_qm_stage_fv (
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic                         i_push,
    input logic                         i_close,
    input logic                         i_runt,
    input logic [zt_pkg::NUM_BANKS-1:0] i_gnt
);

  import zt_pkg::*;
  import zt_qm_pkg::*;

  localparam int STAGE = STAGE_WORDS;
  localparam int CNT_W = $clog2(STAGE + 1);
  localparam int SINCE_W = 4;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic      [   WIDX_W-1:0]             words_r;
  bank_req_t [NUM_BANKS-1:0]             bank_req;
  logic      [NUM_BANKS-1:0][WORD_W-1:0] bank_data;
  logic      [    CNT_W-1:0]             frame_written;
  logic      [    CNT_W-1:0]             end_written;

  zt_qm_stage #(
      .PORT (0),
      .STAGE(STAGE)
  ) u_stage (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_push         (i_push),
      .i_push_data    ('0),
      .i_push_cell    ('0),
      .i_push_widx    (words_r),
      .i_close        (i_close),
      .i_runt         (i_runt),
      .i_link_busy    (1'b0),
      .i_link_cell    ('0),
      .o_bank_req     (bank_req),
      .o_bank_data    (bank_data),
      .i_bank_gnt     (i_gnt),
      .o_frame_written(frame_written),
      .o_end_written  (end_written)
  );

  // ===========================================================================
  // Lane
  // ===========================================================================

  // A lane delivers at most two bytes a cycle. A full word follows the word
  // or frame end before it by at least eight cycles, and a frame's last word
  // can follow the word before it in the next cycle. A runt has at most three
  // words before its last beat, and every other frame at least four words.
  logic [SINCE_W-1:0] since_r;
  logic               event_now;

  assign event_now = i_push || i_close;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      words_r <= '0;
      since_r <= SINCE_W'(7);
    end else begin
      if (i_close) begin
        words_r <= '0;
      end else if (i_push) begin
        words_r <= words_r + WIDX_W'(1);
      end
      if (event_now) begin
        since_r <= '0;
      end else if (since_r != '1) begin
        since_r <= since_r + SINCE_W'(1);
      end
    end
  end

  always_comb begin
    if (i_rst_n) begin
      assume (!i_push || i_close || since_r >= SINCE_W'(7));
      assume (!i_runt || (i_close && words_r <= WIDX_W'(3)));
      assume (!i_close || i_runt || words_r >= WIDX_W'(4) ||
              (words_r == WIDX_W'(3) && i_push && since_r >= SINCE_W'(7)));
      assume (!i_close || i_push || (!i_runt && words_r >= WIDX_W'(4) && words_r[1:0] == 2'd0));
      assume (words_r < WIDX_W'(40));
    end
  end

  // ===========================================================================
  // Banks
  // ===========================================================================

  // Each bank grants only what is asked, and grants a request by the cycle
  // in which it has waited WAIT_BOUND cycles
  logic [NUM_BANKS-1:0][WAIT_W-1:0] wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        wait_r[b] <= (bank_req[b].valid && !i_gnt[b]) ? wait_r[b] + WAIT_W'(1) : '0;
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      assume (!i_gnt[b] || bank_req[b].valid);
      assume (!bank_req[b].valid || wait_r[b] < WAIT_W'(WAIT_BOUND) || i_gnt[b]);
    end
  end

  // The proof leaves out words that find an earlier word of the writer still
  // waiting at their bank, which only a frame boundary can bring about
  logic [NUM_BANKS-1:0] waiting;
  logic [BANK_W-1:0]    push_bank;

  always_comb begin
    waiting = '0;
    for (int i = 0; i < STAGE; i++) begin
      if (u_stage.pend[i] && !u_stage.gnt[i]) begin
        waiting[u_stage.bank_r[i]] = 1'b1;
      end
    end
    push_bank = bank_of('0, (LEN_W - 4)'(words_r));
  end

`ifdef FORMAL_APART
  always_comb begin
    if (i_rst_n) begin
      assume (!i_push || !waiting[push_bank]);
    end
  end
`endif

  // The witness follows frames of 65 bytes at the least gap, each access
  // granted at the bound
`ifdef FORMAL_WITNESS
  always_comb begin
    if (i_rst_n) begin
      assume (!i_runt);
      assume (i_close == (words_r == WIDX_W'(4)));
      assume (i_push == (words_r == WIDX_W'(4) || since_r >= SINCE_W'(7)));
      for (int b = 0; b < NUM_BANKS; b++) begin
        assume (i_gnt[b] == (bank_req[b].valid && wait_r[b] == WAIT_W'(WAIT_BOUND)));
      end
    end
  end
`endif

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic put;

  assign put = i_push && !(i_close && i_runt);

`ifdef FORMAL_WITNESS
  // Words held behind frame boundaries at one bank fill the stage
  w_stage_full :
  assert property (@(posedge i_clk)
    !i_rst_n || !put || u_stage.cnt_r < CNT_W'(STAGE) || u_stage.ret_n != '0);
`else
  a_stage_room :
  assert property (@(posedge i_clk)
    !i_rst_n || !put || u_stage.cnt_r < CNT_W'(STAGE) || u_stage.ret_n != '0);

  a_bank_wait :
  assert property (@(posedge i_clk) !i_rst_n || (wait_r[0] <= WAIT_W'(WAIT_BOUND) &&
                                                 wait_r[1] <= WAIT_W'(WAIT_BOUND) &&
                                                 wait_r[2] <= WAIT_W'(WAIT_BOUND) &&
                                                 wait_r[3] <= WAIT_W'(WAIT_BOUND)));
`endif

`ifdef FORMAL_APART
  // Four words at most, the count the sizing gives without a frame boundary
  a_four_words :
  assert property (@(posedge i_clk) !i_rst_n || u_stage.cnt_r <= CNT_W'(4));
`endif

  // ===========================================================================
  // Covers
  // ===========================================================================

  // A grant to a word while an older one still waits
  logic passed;

  always_comb begin
    passed = 1'b0;
    for (int i = 0; i < STAGE; i++) begin
      for (int j = 0; j < STAGE; j++) begin
        if (u_stage.gnt[i] && u_stage.pend[j] && !u_stage.gnt[j] &&
            (u_stage.age[j] < u_stage.age[i])) begin
          passed = 1'b1;
        end
      end
    end
  end

  c_four_words :
  cover property (@(posedge i_clk) i_rst_n && u_stage.cnt_r == CNT_W'(4));

  c_out_of_order :
  cover property (@(posedge i_clk) i_rst_n && passed);

  c_wait_bound :
  cover property (@(posedge i_clk) i_rst_n && i_gnt[0] && wait_r[0] == WAIT_W'(WAIT_BOUND));

`ifndef FORMAL_APART
  // A word held behind an earlier word of the writer at its bank
  c_behind :
  cover property (@(posedge i_clk) i_rst_n && i_push && waiting[push_bank]);
`endif

  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  // ===========================================================================
  // Concurrent forms for the simulator
  // ===========================================================================

`ifndef FORMAL
  s_stage_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    put |-> (u_stage.cnt_r < CNT_W'(STAGE) || u_stage.ret_n != '0));
`endif

endmodule
