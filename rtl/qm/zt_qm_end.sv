// =============================================================================
// zt_qm_end.sv : ingress writer's end records and status writes
// =============================================================================

module zt_qm_end
  import zt_pkg::*;
  import zt_qm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Frame that takes a record this cycle
    input logic               i_end,
    input logic  [CELL_W-1:0] i_end_id,
    input logic  [ LEN_W-1:0] i_end_len,
    input ferr_e              i_end_err,
    input logic  [WIDX_W-1:0] i_end_words,
    input logic               i_end_back,

    // Staged words of ended frames written this cycle, oldest first
    input logic [STAGE_CNT_W-1:0] i_written,

    // Frame dropped by a decision after its end
    input  logic              i_drop,
    input  logic [CELL_W-1:0] i_drop_id,
    output logic              o_drop_kept,

    // Head of a dropped frame back to the store
    output logic              o_back,
    output logic [CELL_W-1:0] o_back_id,

    // Final length and status
    output logic                    o_stat_req,
    output logic       [CELL_W-1:0] o_stat_id,
    output desc_stat_t              o_stat_data,
    input  logic                    i_stat_gnt,

    // Progress for cut-through readers
    input  wr_prog_t i_prog,
    output wr_prog_t o_prog,
    output wr_prog_t o_prog_end,
    output wr_fin_t  o_fin,

    // Dropped heads that wait for their status
    output logic [1:0] o_heads
);

  // ===========================================================================
  // Records
  // ===========================================================================

  // Place 0 holds the record being written into the status RAM. Place 1 holds
  // the next, which stays on the progress port of the frame being stored
  // until place 0 is written, so that readers and admission see both.
  logic                 end_r;
  logic    [CELL_W-1:0] end_id_r;
  logic    [ LEN_W-1:0] end_len_r;
  ferr_e                end_err_r;
  logic    [WIDX_W-1:0] end_words_r;
  logic                 end_back_r;

  logic                 next_r;
  logic    [CELL_W-1:0] next_id_r;
  logic    [ LEN_W-1:0] next_len_r;
  ferr_e                next_err_r;
  logic    [WIDX_W-1:0] next_words_r;
  logic                 next_back_r;

  wr_fin_t              fin_r;

  logic                 written;
  logic                 hit_end;
  logic                 hit_next;

  // A frame that takes a record stages exactly words_of(len) words, and its
  // status waits until all of them are written
  logic    [WIDX_W-1:0] end_left;
  logic    [WIDX_W-1:0] to_end;
  logic    [WIDX_W-1:0] to_next;

  always_comb begin
    end_left = words_of(end_len_r) - end_words_r;
    to_end   = (WIDX_W'(i_written) > end_left) ? end_left : WIDX_W'(i_written);
    to_next  = WIDX_W'(i_written) - to_end;
  end

  assign o_stat_req        = end_r && (end_left == '0);
  assign o_stat_id         = end_id_r;
  assign o_stat_data.len   = end_len_r;
  assign o_stat_data.err   = end_err_r;
  assign written           = o_stat_req && i_stat_gnt;

  assign hit_end           = i_drop && end_r && (end_id_r == i_drop_id);
  assign hit_next          = i_drop && next_r && (next_id_r == i_drop_id);
  assign o_drop_kept       = hit_end || hit_next;

  assign o_back            = written && (end_back_r || hit_end);
  assign o_back_id         = end_id_r;

  assign o_prog            = next_r ? '{active: 1'b1, id: next_id_r, words: next_words_r} : i_prog;
  assign o_prog_end.active = end_r;
  assign o_prog_end.id     = end_id_r;
  assign o_prog_end.words  = end_words_r;
  assign o_fin             = fin_r;
  assign o_heads           = 2'(end_back_r) + 2'(next_back_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_r        <= 1'b0;
      end_id_r     <= '0;
      end_len_r    <= '0;
      end_err_r    <= FERR_NONE;
      end_words_r  <= '0;
      end_back_r   <= 1'b0;
      next_r       <= 1'b0;
      next_id_r    <= '0;
      next_len_r   <= '0;
      next_err_r   <= FERR_NONE;
      next_words_r <= '0;
      next_back_r  <= 1'b0;
      fin_r        <= '0;
    end else begin
      logic              end_v;
      logic [WIDX_W-1:0] end_words;
      logic              end_back;
      logic              next_v;
      logic [WIDX_W-1:0] next_words;
      logic              next_back;

      end_v      = end_r;
      end_words  = end_words_r;
      end_back   = end_back_r || hit_end;
      next_v     = next_r;
      next_words = next_words_r;
      next_back  = next_back_r || hit_next;

      // Staged words written, those of the older record first
      end_words  = end_words + to_end;
      next_words = next_words + to_next;

      // Status recorded, the next record moves up
      fin_r <= '0;
      if (written) begin
        fin_r <= '{valid: 1'b1, id: end_id_r, len: end_len_r, err: end_err_r};
        end_v     = next_r;
        end_words = next_words;
        end_back  = next_back;
        next_v    = 1'b0;
        next_back = 1'b0;
        if (next_r) begin
          end_id_r  <= next_id_r;
          end_len_r <= next_len_r;
          end_err_r <= next_err_r;
        end
      end

      // New record into the first free place
      if (i_end && !end_v) begin
        end_v     = 1'b1;
        end_words = i_end_words;
        end_back  = i_end_back;
        end_id_r  <= i_end_id;
        end_len_r <= i_end_len;
        end_err_r <= i_end_err;
      end else if (i_end) begin
        next_v     = 1'b1;
        next_words = i_end_words;
        next_back  = i_end_back;
        next_id_r  <= i_end_id;
        next_len_r <= i_end_len;
        next_err_r <= i_end_err;
      end

      end_r        <= end_v;
      end_words_r  <= end_words;
      end_back_r   <= end_back;
      next_r       <= next_v;
      next_words_r <= next_words;
      next_back_r  <= next_back;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Depth bound. Frames that take a record end at least FRAME_CYCLES apart.
  // A record waits for its last staged words and then for the status RAM,
  // whose round robin takes it within NUM_BPORTS - 1 cycles, so two places
  // are enough while the words of a frame are written within FRAME_CYCLES of
  // its end.
  a_two_ending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_end |-> (!next_r || written));

  a_words_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_written != '0) |-> (end_r && (!next_r || to_next <= words_of(
      next_len_r
  ) - next_words_r) && (next_r || to_next == '0)));

  a_end_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) end_r |-> (end_words_r <= words_of(
      end_len_r
  )));

  logic [WAIT_W-1:0] next_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_wait_r <= '0;
    end else begin
      next_wait_r <= (next_r && !written) ? next_wait_r + WAIT_W'(1) : '0;
    end
  end

  a_next_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) next_wait_r < WAIT_W'(NUM_BPORTS));

  // A record stays until its status is written, because a reader that
  // follows the frame learns its end only from that status
  a_end_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (end_r && !written) |=>
    (end_r && $stable(
      end_id_r
  ) && $stable(
      end_len_r
  ) && $stable(
      end_err_r
  )));

  a_next_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (next_r && !written) |=>
    (next_r && $stable(
      next_id_r
  ) && $stable(
      next_len_r
  ) && $stable(
      next_err_r
  )));

  // A frame dropped after its end matches at most one record
  a_drop_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(hit_end && hit_next));

  a_back_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(hit_end && end_back_r) && !(hit_next && next_back_r));
`endif

endmodule
