// =============================================================================
// zt_csr_cnt.sv : one port's statistics bank with pre-counters
// =============================================================================

module zt_csr_cnt #(
    parameter int NUM_EVT  = 16,
    parameter int NUM_WIDE = 2,
    parameter int INC_W    = 11,
    parameter int PRE_W    = 8,
    parameter int WIDE_W   = 16,
    parameter int CNT_W    = 32,
    parameter int WIDE_CNT = 64,
    parameter int NUM_CNT  = NUM_EVT + NUM_WIDE,
    parameter int IDX_W    = $clog2(NUM_CNT)
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic [ NUM_EVT-1:0]            i_evt,
    input  logic [NUM_WIDE-1:0][INC_W-1:0] i_inc,
    input  logic [   IDX_W-1:0]            i_rd_idx,
    input  logic                           i_clear,
    output logic [WIDE_CNT-1:0]            o_count
);

  // ===========================================================================
  // Flush states
  // ===========================================================================

  typedef enum logic [1:0] {
    FL_READ    = 2'd0,
    FL_CAPTURE = 2'd1,
    FL_WRITE   = 2'd2
  } flush_e;

  // ===========================================================================
  // Signals
  // ===========================================================================

  // Pre-counters, event counters first and the wide ones above them, all
  // zero-extended to WIDE_W for the flush
  logic   [NUM_CNT-1:0][WIDE_W-1:0] pre_r;
  logic   [NUM_CNT-1:0][WIDE_W-1:0] pre_nxt;
  logic   [NUM_CNT-1:0][WIDE_W-1:0] inc;
  logic   [NUM_CNT-1:0]             written_r;
  logic   [NUM_CNT-1:0]             written_nxt;
  flush_e                           state_r;
  flush_e                           state_nxt;
  logic   [  IDX_W-1:0]             flush_idx_r;
  logic   [  IDX_W-1:0]             flush_idx_nxt;
  logic   [WIDE_CNT-1:0]            sum_r;
  logic   [WIDE_CNT-1:0]            sum_nxt;
  logic                             inflight_r;
  logic                             inflight_nxt;
  logic   [ WIDE_W-1:0]             flush_pre_r;
  logic                             flush_written_r;
  logic   [  CNT_W-1:0]             flush_word_r;
  logic   [  IDX_W-1:0]             flush_idx_inc;
  logic                             clear_flush;
  logic                             bank_we;
  logic   [WIDE_CNT-1:0]            bank_value;
  logic   [WIDE_CNT-1:0]            read_base;

  // Upper words of the wide counters, which the bank does not hold
  localparam int TOP_W = WIDE_CNT - CNT_W;

  logic   [NUM_WIDE-1:0][TOP_W-1:0] top_r;
  logic   [NUM_WIDE-1:0][TOP_W-1:0] top_nxt;
  logic   [   TOP_W-1:0]            flush_top;
  logic   [   TOP_W-1:0]            read_top;
  logic                             flush_wide;

  // ===========================================================================
  // Flush engine
  // ===========================================================================

  assign bank_value = flush_written_r ? {flush_top, flush_word_r} : '0;

  // The sweep wraps at the last counter, not at a power of two
  assign flush_idx_inc = (flush_idx_r == IDX_W'(NUM_CNT - 1)) ? '0 : flush_idx_r + IDX_W'(1);

  // Index views zero-extended to the full index range, so that no read of
  // the pre-counters or flags passes the last counter
  localparam int SPAN = 1 << IDX_W;

  logic [SPAN-1:0][WIDE_W-1:0] pre_view;
  logic [SPAN-1:0]             written_view;

  assign pre_view     = $bits(pre_view)'(pre_r);
  assign written_view = SPAN'(written_r);

  // Upper word of the counter under flush and of the one being read
  always_comb begin
    flush_wide = 1'b0;
    flush_top  = '0;
    read_top   = '0;
    for (int w = 0; w < NUM_WIDE; w++) begin
      if (flush_idx_r == IDX_W'(NUM_EVT + w)) begin
        flush_wide = 1'b1;
        flush_top  = top_r[w];
      end
      if (i_rd_idx == IDX_W'(NUM_EVT + w)) begin
        read_top = top_r[w];
      end
    end
  end

  always_comb begin
    state_nxt     = state_r;
    flush_idx_nxt = flush_idx_r;
    sum_nxt       = sum_r;
    inflight_nxt  = inflight_r;
    written_nxt   = written_r;
    top_nxt       = top_r;
    bank_we       = 1'b0;

    for (int i = 0; i < NUM_CNT; i++) begin
      pre_nxt[i] = pre_r[i] + inc[i];
    end

    case (state_r)
      FL_READ: begin
        state_nxt = FL_CAPTURE;
      end
      FL_CAPTURE: begin
        sum_nxt      = bank_value + WIDE_CNT'(flush_pre_r);
        inflight_nxt = 1'b1;
        state_nxt    = FL_WRITE;
        if (!flush_wide) begin
          sum_nxt[WIDE_CNT-1:CNT_W] = '0;
        end
        if (clear_flush) begin
          sum_nxt = '0;
        end
        for (int i = 0; i < NUM_CNT; i++) begin
          if (flush_idx_r == IDX_W'(i)) begin
            pre_nxt[i] = inc[i];
          end
        end
      end
      default: begin
        bank_we       = 1'b1;
        inflight_nxt  = 1'b0;
        flush_idx_nxt = flush_idx_inc;
        state_nxt     = FL_READ;
        for (int i = 0; i < NUM_CNT; i++) begin
          if (flush_idx_r == IDX_W'(i)) begin
            written_nxt[i] = 1'b1;
          end
        end
        for (int w = 0; w < NUM_WIDE; w++) begin
          if (flush_idx_r == IDX_W'(NUM_EVT + w)) begin
            top_nxt[w] = clear_flush ? '0 : sum_r[WIDE_CNT-1:CNT_W];
          end
        end
      end
    endcase

    // A clearing read restarts its counter from the events of its access
    // cycle. A flush of that counter then captures or writes zero, or starts
    // from zero.
    if (i_clear) begin
      for (int i = 0; i < NUM_CNT; i++) begin
        if (i_rd_idx == IDX_W'(i)) begin
          pre_nxt[i] = inc[i];
          if (!(state_r == FL_WRITE && flush_idx_r == i_rd_idx)) begin
            written_nxt[i] = 1'b0;
          end
        end
      end
    end

    // Event pre-counters keep only PRE_W bits
    for (int i = 0; i < NUM_EVT; i++) begin
      pre_nxt[i][WIDE_W-1:PRE_W] = '0;
    end
  end

  // ===========================================================================
  // Increments
  // ===========================================================================

  always_comb begin
    for (int i = 0; i < NUM_EVT; i++) begin
      inc[i] = WIDE_W'(i_evt[i]);
    end
    for (int i = 0; i < NUM_WIDE; i++) begin
      inc[NUM_EVT+i] = WIDE_W'(i_inc[i]);
    end
  end

  assign clear_flush = i_clear && flush_idx_r == i_rd_idx;

  logic [SPAN-1:0][WIDE_W-1:0] pre_next_view;

  assign pre_next_view = $bits(pre_next_view)'(pre_nxt);

  // ===========================================================================
  // Flush operands
  // ===========================================================================

  // The pre-counter and written flag of the counter under flush are taken
  // one cycle ahead, in every FL_READ cycle, so the capture add starts from
  // flops. The last FL_READ cycle holds the values that capture sees.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_pre_r     <= '0;
      flush_written_r <= 1'b0;
    end else if (state_r == FL_READ) begin
      flush_pre_r     <= pre_next_view[flush_idx_r];
      flush_written_r <= written_view[flush_idx_r] && !clear_flush;
    end
  end

  // ===========================================================================
  // Bank
  // ===========================================================================

  // The bank is a register array with two read ports, so a register read
  // looks up its counter in the decode cycle from the registered index and
  // never holds up the flush. The flush reads its word one cycle ahead of the
  // capture add. Only the flush writes the words, and they need no reset,
  // because a word is read only once its written flag is set.
  logic [NUM_CNT-1:0][CNT_W-1:0] bank_r;
  logic [   SPAN-1:0][CNT_W-1:0] bank_view;
  logic [  CNT_W-1:0]            bank_word;

  assign bank_view = $bits(bank_view)'(bank_r);
  assign bank_word = bank_view[i_rd_idx];

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NUM_CNT; i++) begin
      if (bank_we && flush_idx_r == IDX_W'(i)) begin
        bank_r[i] <= clear_flush ? '0 : sum_r[CNT_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_word_r <= '0;
    end else if (state_r == FL_READ) begin
      flush_word_r <= bank_view[flush_idx_r];
    end
  end

  // ===========================================================================
  // Register read
  // ===========================================================================

  localparam int HIGH_W = WIDE_CNT - WIDE_W;

  logic [HIGH_W-1:0] bank_high_inc;
  logic [HIGH_W-1:0] sum_high_inc;
  logic [HIGH_W-1:0] read_high_inc;
  logic [  WIDE_W:0] read_low;
  logic [WIDE_CNT-1:0] bank_full;

  // The read sum is split at the pre-counter width, and the upper part is
  // incremented ahead of the lower add and picked by its carry. The whole
  // read has to fit in the decode cycle of the register access.
  assign bank_full     = {read_top, bank_word};
  assign bank_high_inc = bank_full[WIDE_CNT-1:WIDE_W] + HIGH_W'(1);
  assign sum_high_inc = sum_r[WIDE_CNT-1:WIDE_W] + HIGH_W'(1);

  // The value in flight between capture and write-back is neither in the
  // bank nor in its pre-counter, so a read of that counter takes it instead.
  always_comb begin
    if (inflight_r && i_rd_idx == flush_idx_r) begin
      read_base     = sum_r;
      read_high_inc = sum_high_inc;
    end else if (written_view[i_rd_idx]) begin
      read_base     = bank_full;
      read_high_inc = bank_high_inc;
    end else begin
      read_base     = '0;
      read_high_inc = HIGH_W'(1);
    end
  end

  assign read_low = {1'b0, read_base[WIDE_W-1:0]} + {1'b0, pre_view[i_rd_idx]};
  assign o_count  = {read_low[WIDE_W] ? read_high_inc : read_base[WIDE_CNT-1:WIDE_W],
                     read_low[WIDE_W-1:0]};

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pre_r       <= '0;
      written_r   <= '0;
      top_r       <= '0;
      state_r     <= FL_READ;
      flush_idx_r <= '0;
      sum_r       <= '0;
      inflight_r  <= 1'b0;
    end else begin
      pre_r       <= pre_nxt;
      written_r   <= written_nxt;
      top_r       <= top_nxt;
      state_r     <= state_nxt;
      flush_idx_r <= flush_idx_nxt;
      sum_r       <= sum_nxt;
      inflight_r  <= inflight_nxt;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS

  // Pre-counters never pass their width
  for (genvar i = 0; i < NUM_EVT; i++) begin : g_pre_check
    a_pre_no_wrap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_evt[i] && pre_r[i] == WIDE_W'((1 << PRE_W) - 1)));
  end
  for (genvar i = NUM_EVT; i < NUM_CNT; i++) begin : g_wide_check
    a_wide_no_wrap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pre_r[i] <= WIDE_W'((1 << WIDE_W) - (1 << INC_W)));
  end

  // Clears come at most every other cycle
  a_clear_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |=> !i_clear);

  // Flush operands match the counter under capture
  a_flush_pre :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == FL_CAPTURE) |-> (flush_pre_r == pre_view[flush_idx_r] &&
                                 flush_written_r == written_view[flush_idx_r]));

  // Split read sum equals the plain one
  a_read_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_count == read_base + WIDE_CNT'(pre_view[i_rd_idx]));

  // Indices stay below the last counter
  a_idx_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    flush_idx_r < IDX_W'(NUM_CNT) && (!i_clear || i_rd_idx < IDX_W'(NUM_CNT)));

  // In-flight value only between capture and write-back
  a_inflight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inflight_r == (state_r == FL_WRITE));

`endif

endmodule
