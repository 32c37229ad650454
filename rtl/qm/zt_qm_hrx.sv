// =============================================================================
// zt_qm_hrx.sv : host queue words to host receive stream
// =============================================================================

module zt_qm_hrx
  import zt_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_ready,
    input  eg_word_t                  i_word,
    input  desc_t                     i_desc,
    output logic                      o_word_ready,
    output logic                      o_tvalid,
    input  logic                      i_tready,
    output logic     [          31:0] o_tdata,
    output logic     [           3:0] o_tkeep,
    output logic                      o_tlast,
    output logic     [HRX_USER_W-1:0] o_tuser
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  // Frames are stored whole and streamed only once their final status is
  // known, because an errored frame must never reach the host.
  localparam int BUF_WORDS = 256;
  localparam int BUF_W = $clog2(BUF_WORDS);
  localparam int META_DEPTH = 4;
  localparam int META_W = $clog2(META_DEPTH);
  localparam int NWORDS_W = 8;
  localparam int BEATS = WORD_BYTES / 4;
  localparam int BEAT_W = $clog2(BEATS);

  typedef struct packed {
    hrx_user_t           user;
    logic [NWORDS_W-1:0] nwords;
    logic [4:0]          nbytes;
  } meta_t;

  // ===========================================================================
  // Signals
  // ===========================================================================

  logic      [       BUF_W:0] wr_ptr_r;
  logic      [       BUF_W:0] wr_ptr_nxt;
  logic      [       BUF_W:0] commit_ptr_r;
  logic      [       BUF_W:0] commit_ptr_nxt;
  logic      [       BUF_W:0] rd_ptr_r;
  logic      [       BUF_W:0] rd_ptr_nxt;
  logic                       in_frame_r;
  logic                       in_frame_nxt;
  logic      [  NWORDS_W-1:0] frame_words_r;
  logic      [  NWORDS_W-1:0] frame_words_nxt;
  hrx_user_t                  frame_user_r;
  hrx_user_t                  frame_user_nxt;

  meta_t     [META_DEPTH-1:0] meta_r;
  logic      [    META_W-1:0] meta_wr_r;
  logic      [    META_W-1:0] meta_rd_r;
  logic      [      META_W:0] meta_count_r;
  logic                       meta_push;
  logic                       meta_pop;
  meta_t                      meta_in;
  meta_t                      meta_head;

  logic      [  NWORDS_W-1:0] rd_left_r;
  logic      [  NWORDS_W-1:0] rd_left_nxt;
  hrx_user_t                  rd_user_r;
  hrx_user_t                  rd_user_nxt;
  logic      [           4:0] rd_nbytes_r;
  logic      [           4:0] rd_nbytes_nxt;
  logic                       rd_issue;
  logic                       rd_first;
  logic                       rd_last;
  logic      [           4:0] rd_bytes;
  logic                       pend_r;
  logic                       pend_first_r;
  logic                       pend_last_r;
  logic      [           4:0] pend_bytes_r;

  logic      [    WORD_W-1:0] cur_data_r;
  logic                       cur_valid_r;
  logic                       cur_valid_nxt;
  logic                       cur_first_r;
  logic                       cur_last_r;
  logic      [           4:0] cur_bytes_r;
  logic      [    BEAT_W-1:0] cur_beat_r;
  logic      [    BEAT_W-1:0] cur_beat_nxt;
  logic      [    BEAT_W-1:0] cur_final_beat;
  logic                       cur_on_final;

  logic                       tvalid_r;
  logic                       tvalid_nxt;
  logic      [          31:0] tdata_r;
  logic      [           3:0] tkeep_r;
  logic                       tlast_r;
  hrx_user_t                  tuser_r;
  logic                       load;

  logic                       buf_full;
  logic                       meta_full;
  logic                       accept;
  logic                       store;
  logic      [       BUF_W:0] store_ptr;
  logic                       ram_en;
  logic      [     BUF_W-1:0] ram_addr;
  logic      [    WORD_W-1:0] ram_rdata;

  // ===========================================================================
  // Word intake
  // ===========================================================================

  logic      [       BUF_W:0] fill;

  assign fill         = wr_ptr_r - rd_ptr_r;
  assign buf_full     = fill[BUF_W];
  assign meta_full    = meta_count_r == (META_W + 1)'(META_DEPTH);
  assign o_word_ready = i_ready && !buf_full && !meta_full && !rd_issue;
  assign accept       = i_word.valid && o_word_ready;
  assign store        = accept && !i_word.skip && (i_word.sof || in_frame_r);
  assign store_ptr    = i_word.sof ? commit_ptr_r : wr_ptr_r;

  always_comb begin
    wr_ptr_nxt      = wr_ptr_r;
    commit_ptr_nxt  = commit_ptr_r;
    in_frame_nxt    = in_frame_r;
    frame_words_nxt = frame_words_r;
    frame_user_nxt  = frame_user_r;
    meta_push       = 1'b0;
    meta_in         = '0;

    if (store) begin
      meta_in.user   = frame_user_r;
      meta_in.nwords = frame_words_r + NWORDS_W'(1);
      meta_in.nbytes = i_word.nbytes;
      if (i_word.sof) begin
        frame_user_nxt.in_port = i_desc.in_port;
        frame_user_nxt.reason  = i_desc.reason;
        frame_user_nxt.sec     = i_desc.tod_sec;
        frame_user_nxt.ns      = 32'(i_desc.tod_ns);
        meta_in.user           = frame_user_nxt;
        meta_in.nwords         = NWORDS_W'(1);
      end
      frame_words_nxt = meta_in.nwords;

      if (!i_word.eof) begin
        wr_ptr_nxt   = store_ptr + (BUF_W + 1)'(1);
        in_frame_nxt = 1'b1;
      end else if (i_word.err == FERR_NONE) begin
        wr_ptr_nxt     = store_ptr + (BUF_W + 1)'(1);
        commit_ptr_nxt = store_ptr + (BUF_W + 1)'(1);
        in_frame_nxt   = 1'b0;
        meta_push      = 1'b1;
      end else begin
        wr_ptr_nxt   = commit_ptr_r;
        in_frame_nxt = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Frame queue
  // ===========================================================================

  assign meta_head = meta_r[meta_rd_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meta_wr_r    <= '0;
      meta_rd_r    <= '0;
      meta_count_r <= '0;
    end else begin
      if (meta_push) begin
        meta_wr_r <= meta_wr_r + META_W'(1);
      end
      if (meta_pop) begin
        meta_rd_r <= meta_rd_r + META_W'(1);
      end
      meta_count_r <= meta_count_r + (META_W + 1)'(meta_push) - (META_W + 1)'(meta_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (meta_push) begin
      meta_r[meta_wr_r] <= meta_in;
    end
  end

  // ===========================================================================
  // Buffer reads
  // ===========================================================================

  assign cur_final_beat = cur_last_r ? BEAT_W'((cur_bytes_r - 5'd1) >> 2) : BEAT_W'(BEATS - 1);
  assign cur_on_final = cur_beat_r == cur_final_beat;
  assign load = !tvalid_r && cur_valid_r;

  assign rd_issue = (rd_left_r != '0 || meta_count_r != '0) && !pend_r &&
                    (!cur_valid_r || (load && cur_on_final));
  assign meta_pop = rd_issue && rd_left_r == '0;

  always_comb begin
    rd_left_nxt   = rd_left_r;
    rd_user_nxt   = rd_user_r;
    rd_nbytes_nxt = rd_nbytes_r;
    rd_first      = 1'b0;
    rd_last       = 1'b0;
    rd_bytes      = 5'(WORD_BYTES);
    rd_ptr_nxt    = rd_ptr_r;

    if (rd_issue) begin
      rd_ptr_nxt = rd_ptr_r + (BUF_W + 1)'(1);
      if (rd_left_r == '0) begin
        rd_user_nxt   = meta_head.user;
        rd_nbytes_nxt = meta_head.nbytes;
        rd_left_nxt   = meta_head.nwords - NWORDS_W'(1);
        rd_first      = 1'b1;
        rd_last       = meta_head.nwords == NWORDS_W'(1);
        rd_bytes      = rd_last ? meta_head.nbytes : 5'(WORD_BYTES);
      end else begin
        rd_left_nxt = rd_left_r - NWORDS_W'(1);
        rd_last     = rd_left_r == NWORDS_W'(1);
        rd_bytes    = rd_last ? rd_nbytes_r : 5'(WORD_BYTES);
      end
    end
  end

  assign ram_en   = rd_issue || store;
  assign ram_addr = rd_issue ? rd_ptr_r[BUF_W-1:0] : store_ptr[BUF_W-1:0];

  zt_ram_sp #(
      .DEPTH(BUF_WORDS),
      .WIDTH(WORD_W)
  ) u_buf (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (!rd_issue),
      .i_addr (ram_addr),
      .i_wdata(i_word.data),
      .i_wmask({WORD_W{1'b1}}),
      .o_rdata(ram_rdata)
  );

  // ===========================================================================
  // Beat serializer
  // ===========================================================================

  always_comb begin
    cur_valid_nxt = cur_valid_r;
    cur_beat_nxt  = cur_beat_r;
    tvalid_nxt    = tvalid_r && !i_tready;

    if (load) begin
      tvalid_nxt   = 1'b1;
      cur_beat_nxt = cur_beat_r + BEAT_W'(1);
      if (cur_on_final) begin
        cur_valid_nxt = 1'b0;
      end
    end
    if (pend_r) begin
      cur_valid_nxt = 1'b1;
      cur_beat_nxt  = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      tdata_r <= cur_data_r[32*int'(cur_beat_r)+:32];
      tlast_r <= cur_last_r && cur_on_final;
      tkeep_r <= 4'hF;
      if (cur_last_r && cur_on_final) begin
        case (cur_bytes_r[1:0])
          2'd1:    tkeep_r <= 4'h1;
          2'd2:    tkeep_r <= 4'h3;
          2'd3:    tkeep_r <= 4'h7;
          default: tkeep_r <= 4'hF;
        endcase
      end
      tuser_r <= (cur_first_r && cur_beat_r == '0) ? rd_user_r : '0;
    end
    if (pend_r) begin
      cur_data_r  <= ram_rdata;
      cur_first_r <= pend_first_r;
      cur_last_r  <= pend_last_r;
      cur_bytes_r <= pend_bytes_r;
    end
  end

  assign o_tvalid = tvalid_r;
  assign o_tdata  = tvalid_r ? tdata_r : '0;
  assign o_tkeep  = tvalid_r ? tkeep_r : '0;
  assign o_tlast  = tvalid_r && tlast_r;
  assign o_tuser  = tvalid_r ? tuser_r : '0;

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r      <= '0;
      commit_ptr_r  <= '0;
      rd_ptr_r      <= '0;
      in_frame_r    <= 1'b0;
      frame_words_r <= '0;
      frame_user_r  <= '0;
      rd_left_r     <= '0;
      rd_user_r     <= '0;
      rd_nbytes_r   <= '0;
      pend_r        <= 1'b0;
      pend_first_r  <= 1'b0;
      pend_last_r   <= 1'b0;
      pend_bytes_r  <= '0;
      cur_valid_r   <= 1'b0;
      cur_beat_r    <= '0;
      tvalid_r      <= 1'b0;
    end else begin
      wr_ptr_r      <= wr_ptr_nxt;
      commit_ptr_r  <= commit_ptr_nxt;
      rd_ptr_r      <= rd_ptr_nxt;
      in_frame_r    <= in_frame_nxt;
      frame_words_r <= frame_words_nxt;
      frame_user_r  <= frame_user_nxt;
      rd_left_r     <= rd_left_nxt;
      rd_user_r     <= rd_user_nxt;
      rd_nbytes_r   <= rd_nbytes_nxt;
      pend_r        <= rd_issue;
      pend_first_r  <= rd_first;
      pend_last_r   <= rd_last;
      pend_bytes_r  <= rd_bytes;
      cur_valid_r   <= cur_valid_nxt;
      cur_beat_r    <= cur_beat_nxt;
      tvalid_r      <= tvalid_nxt;
    end
  end

  // ===========================================================================
  // Unused descriptor and word fields
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_desc;
  assign unused_desc = ^{i_desc.tc, i_desc.ts_req, i_desc.tag, i_desc.rc_sec, i_desc.rc_ns,
                         i_desc.rc_sub, i_desc.rr_acc, i_desc.ptp, i_desc.key, i_desc.ts_hit,
                         i_desc.ts_corr};
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS

  // Buffer occupancy
  a_buf_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill <= (BUF_W + 1)'(BUF_WORDS));

  // Frame queue bounds
  a_meta_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(meta_push && meta_full));
  a_meta_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(meta_pop && meta_count_r == '0));

  // Word source holds its word
  a_word_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_word.valid && !o_word_ready) |=> (i_word.valid && $stable(
      i_word
  )));

  // Longest frame fits twice
  a_frame_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_words_r <= NWORDS_W'((MAX_FRAME + WORD_BYTES - 1) / WORD_BYTES));

  // Stream holds its beat, one beat per two cycles
  a_axis_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_tvalid && !i_tready) |=> (o_tvalid && $stable(
      o_tdata
  ) && $stable(
      o_tlast
  )));
  a_axis_rate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_tvalid && i_tready) |=> !o_tvalid);

  // Nothing before the core is ready
  a_ready_gated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_ready |-> !o_word_ready);

  // One read in flight, landing in an empty serializer
  a_pend_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pend_r |-> !cur_valid_r);

`endif

endmodule
