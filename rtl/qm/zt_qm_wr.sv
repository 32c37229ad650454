// =============================================================================
// zt_qm_wr.sv : ingress writer, beats to cells
// =============================================================================

module zt_qm_wr
  import zt_pkg::*;
  import zt_qm_pkg::*;
#(
    parameter int PORT        = 0,
    parameter int STORE_CELLS = zt_qm_pkg::STORE_CELLS
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_ready,

    // Ingress
    input  rx_beat_t  i_beat,
    input  logic      i_sdu_err,
    input  rx_stamp_t i_stamp,
    output frame_id_t o_frame_id,

    // Bank writes, one request per bank
    output bank_req_t [NUM_BANKS-1:0]             o_bank_req,
    output logic      [NUM_BANKS-1:0][WORD_W-1:0] o_bank_data,
    input  logic      [NUM_BANKS-1:0]             i_bank_gnt,

    // Cell link write
    output logic              o_link_req,
    output logic [CELL_W-1:0] o_link_addr,
    output logic [CELL_W-1:0] o_link_data,
    input  logic              i_link_gnt,

    // Cell allocation
    output logic              o_alloc_req,
    output logic              o_alloc_pair,
    input  logic              i_alloc_gnt,
    input  logic [CELL_W-1:0] i_alloc_id,
    input  logic [CELL_W-1:0] i_alloc_id2,
    input  logic              i_alloc_two,

    // Descriptor at start of frame
    output logic                   o_sof_req,
    output logic      [CELL_W-1:0] o_sof_id,
    output desc_sof_t              o_sof_data,
    input  logic                   i_sof_gnt,

    // Final length and status
    output logic                    o_stat_req,
    output logic       [CELL_W-1:0] o_stat_id,
    output desc_stat_t              o_stat_data,
    input  logic                    i_stat_gnt,

    // Progress for cut-through readers
    output wr_prog_t o_prog,
    output wr_prog_t o_prog_end,
    output wr_fin_t  o_fin,
    output logic     o_busy,

    // Decision outcome and follow-up
    input  dec_note_t i_note,
    output rel_t      o_rel,
    input  logic      i_rel_gnt,

    // Cells the free list owes the store
    output logic [STORE_W-1:0] o_owed,

    output logic o_nocell
);

  localparam int SPARES = STORE_CELLS;
  localparam int UNDEC = UNDECIDED_CELLS;
  localparam int UNDEC_W = $clog2(UNDEC + 1);

  // ===========================================================================
  // State
  // ===========================================================================

  logic      [     CELL_W-1:0]             wcell_r;
  logic      [    NCELL_W-1:0]             held_r;
  logic      [      UNDEC-1:0][CELL_W-1:0] held_id_r;

  logic                                    in_frame_r;
  logic                                    busy_r;
  logic      [     CELL_W-1:0]             id_r;
  logic      [      LEN_W-1:0]             len_r;
  logic      [     WORD_W-1:0]             asm_r;
  logic      [            4:0]             asm_cnt_r;
  logic      [     WIDX_W-1:0]             widx_r;
  logic      [    NCELL_W-1:0]             cells_r;
  logic      [     WIDX_W-1:0]             words_r;

  logic                                    link_busy_r;
  logic      [     CELL_W-1:0]             link_addr_r;
  logic      [     CELL_W-1:0]             link_data_r;
  logic                                    link_need_r;

  logic                                    dec_r;
  logic                                    keep_r;
  logic      [ NUM_BPORTS-1:0]             mask_r;
  logic      [       TC_W-1:0]             tc_r;
  logic      [    NCELL_W-1:0]             dnmax_r;

  logic                                    sof_pend_r;
  logic      [     CELL_W-1:0]             sof_id_r;
  desc_sof_t                               sof_data_r;

  rel_t                                    rel_r;
  frame_id_t                               fid_r;
  logic                                    nocell_r;

  // ===========================================================================
  // Staged words
  // ===========================================================================

  logic                                    push;
  logic      [     WORD_W-1:0]             push_data;
  logic      [     CELL_W-1:0]             push_cell;
  logic      [     WIDX_W-1:0]             push_widx;
  logic                                    close;
  logic                                    close_runt;
  logic      [STAGE_CNT_W-1:0]             frame_written;
  logic      [STAGE_CNT_W-1:0]             end_written;

  zt_qm_stage #(
      .PORT (PORT),
      .STAGE(STAGE_WORDS)
  ) u_stage (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_push         (push),
      .i_push_data    (push_data),
      .i_push_cell    (push_cell),
      .i_push_widx    (push_widx),
      .i_close        (close),
      .i_runt         (close_runt),
      .i_link_busy    (link_busy_r),
      .i_link_cell    (link_data_r),
      .o_bank_req     (o_bank_req),
      .o_bank_data    (o_bank_data),
      .i_bank_gnt     (i_bank_gnt),
      .o_frame_written(frame_written),
      .o_end_written  (end_written)
  );

  assign o_link_req  = link_busy_r;
  assign o_link_addr = link_addr_r;
  assign o_link_data = link_data_r;

  assign o_sof_req   = sof_pend_r;
  assign o_sof_id    = sof_id_r;
  assign o_sof_data  = sof_data_r;

  assign o_busy      = busy_r;

  assign o_rel       = rel_r;
  assign o_frame_id  = fid_r;
  assign o_nocell    = nocell_r;

  // ===========================================================================
  // Store of spare cells
  // ===========================================================================

  // Cells given back in one cycle: a runt's, those of a frame dropped after
  // its end and its head, the head of a dropped frame once its status is
  // recorded, and the rest of a frame dropped before its end. The head of a
  // dropped frame waits for its status, because the head names the frame.
  localparam int RET_RUNT = 0;
  localparam int RET_OLD = UNDEC;
  localparam int RET_OLD_HEAD = 2 * UNDEC - 1;
  localparam int RET_END_BACK = 2 * UNDEC;
  localparam int RET_DROP = 2 * UNDEC + 1;
  localparam int RETURNS = 3 * UNDEC;

  logic                           spare_ok;
  logic [ CELL_W-1:0]             spare_id;
  logic                           head_ok;
  logic [ CELL_W-1:0]             head_id;
  logic                           take;
  logic [STORE_W-1:0]             owe;
  logic [RETURNS-1:0]             ret_valid;
  logic [RETURNS-1:0][CELL_W-1:0] ret_id;
  logic [STORE_W-1:0]             spares;

  zt_qm_store #(
      .PORT   (PORT),
      .SPARES (SPARES),
      .RETURNS(RETURNS)
  ) u_store (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_alloc_req (o_alloc_req),
      .o_alloc_pair(o_alloc_pair),
      .i_alloc_gnt (i_alloc_gnt),
      .i_alloc_id  (i_alloc_id),
      .i_alloc_id2 (i_alloc_id2),
      .i_alloc_two (i_alloc_two),
      .i_owe       (owe),
      .o_owed      (o_owed),
      .o_spare_ok  (spare_ok),
      .o_spare_id  (spare_id),
      .o_head_ok   (head_ok),
      .o_head_id   (head_id),
      .i_take      (take),
      .i_ret_valid (ret_valid),
      .i_ret_id    (ret_id),
      .o_spares    (spares)
  );

  // ===========================================================================
  // Frame storage
  // ===========================================================================

  logic                           beat_v;
  logic                           note_cur;
  logic                           note_old;
  logic [ CELL_W-1:0]             old_id;
  logic [NCELL_W-1:0]             old_cells;
  logic [  UNDEC-1:0][CELL_W-1:0] old_ids;
  logic                           old_end;
  logic                           old_open;
  logic [STORE_W-1:0]             old_held;

  assign beat_v   = i_ready && i_beat.valid && (in_frame_r || i_beat.sof);
  assign note_cur = i_note.valid && busy_r && (i_note.id == id_r);

  // ===========================================================================
  // End records
  // ===========================================================================

  logic                            rec_new;
  logic  [ CELL_W-1:0]             rec_id;
  logic  [NCELL_W-1:0]             rec_cells;
  logic  [  UNDEC-1:0][CELL_W-1:0] rec_ids;
  logic  [  LEN_W-1:0]             rec_len;
  ferr_e                           rec_err;
  logic  [ WIDX_W-1:0]             rec_words;
  logic                            rec_back;
  logic                            drop_kept;
  logic                            back;
  logic  [ CELL_W-1:0]             back_id;
  logic  [        1:0]             heads;

  zt_qm_end u_end (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_end      (rec_new),
      .i_end_id   (rec_id),
      .i_end_len  (rec_len),
      .i_end_err  (rec_err),
      .i_end_words(rec_words),
      .i_end_back (rec_back),
      .i_written  (end_written),
      .i_drop     (note_old && !i_note.keep),
      .i_drop_id  (old_id),
      .o_drop_kept(drop_kept),
      .o_back     (back),
      .o_back_id  (back_id),
      .o_stat_req (o_stat_req),
      .o_stat_id  (o_stat_id),
      .o_stat_data(o_stat_data),
      .i_stat_gnt (i_stat_gnt),
      .i_prog     ('{active: busy_r, id: id_r, words: words_r}),
      .o_prog     (o_prog),
      .o_prog_end (o_prog_end),
      .o_fin      (o_fin),
      .o_heads    (heads)
  );

  // Frames ended before their decision
  zt_qm_late u_late (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_note_v   (i_note.valid),
      .i_note_id  (i_note.id),
      .i_note_cur (note_cur),
      .o_hit      (note_old),
      .o_hit_id   (old_id),
      .o_hit_cells(old_cells),
      .o_hit_ids  (old_ids),
      .i_put      (old_end),
      .i_put_id   (rec_id),
      .i_put_cells(rec_cells),
      .i_put_ids  (rec_ids),
      .o_open     (old_open),
      .o_cells    (old_held)
  );

  // Next state
  logic                                   in_frame_nxt;
  logic      [    CELL_W-1:0]             wcell_nxt;
  logic      [   NCELL_W-1:0]             held_nxt;
  logic      [     UNDEC-1:0][CELL_W-1:0] held_id_nxt;
  logic                                   busy_nxt;
  logic      [    CELL_W-1:0]             id_nxt;
  logic      [     LEN_W-1:0]             len_nxt;
  logic      [    WORD_W-1:0]             asm_nxt;
  logic      [           4:0]             asm_cnt_nxt;
  logic      [    WIDX_W-1:0]             widx_nxt;
  logic      [   NCELL_W-1:0]             cells_nxt;
  logic      [    WIDX_W-1:0]             words_nxt;
  logic                                   link_busy_nxt;
  logic      [    CELL_W-1:0]             link_addr_nxt;
  logic      [    CELL_W-1:0]             link_data_nxt;
  logic                                   link_need_nxt;
  logic                                   dec_nxt;
  logic                                   keep_nxt;
  logic      [NUM_BPORTS-1:0]             mask_nxt;
  logic      [      TC_W-1:0]             tc_nxt;
  logic      [   NCELL_W-1:0]             dnmax_nxt;
  logic                                   sof_pend_nxt;
  logic      [    CELL_W-1:0]             sof_id_nxt;
  desc_sof_t                              sof_data_nxt;
  rel_t                                   rel_nxt;
  frame_id_t                              fid_nxt;
  logic                                   nocell_nxt;

  always_comb begin
    logic  [ CELL_W-1:0]             wcell;
    logic  [NCELL_W-1:0]             held;
    logic  [  UNDEC-1:0][CELL_W-1:0] held_id;
    logic  [ CELL_W-1:0]             head;
    logic                            room;
    logic                            busy;
    logic  [  LEN_W-1:0]             len;
    logic  [ WORD_W-1:0]             asm;
    logic  [        4:0]             asm_cnt;
    logic  [ WIDX_W-1:0]             widx;
    logic  [NCELL_W-1:0]             cells;
    logic  [ WIDX_W-1:0]             words;
    logic                            link_need;
    logic                            dec;
    logic                            keep;
    logic                            store_end;
    logic                            runt;
    ferr_e                           store_err;
    logic                            enter_fail;
    rel_t                            rel;

    wcell         = wcell_r;
    held          = held_r;
    held_id       = held_id_r;
    head          = id_r;
    room          = 1'b0;
    busy          = busy_r;
    len           = len_r;
    asm           = asm_r;
    asm_cnt       = asm_cnt_r;
    widx          = widx_r;
    cells         = cells_r;
    words         = words_r;
    link_need     = link_need_r;
    dec           = dec_r || note_cur;
    keep          = note_cur ? i_note.keep : keep_r;
    store_end     = 1'b0;
    store_err     = FERR_NONE;
    enter_fail    = 1'b0;
    old_end       = 1'b0;
    rel           = rel_r;

    push          = 1'b0;
    push_data     = '0;
    push_cell     = '0;
    push_widx     = '0;
    take          = 1'b0;
    owe           = '0;
    ret_valid     = '0;
    ret_id        = '0;

    in_frame_nxt  = in_frame_r;
    id_nxt        = id_r;
    link_busy_nxt = link_busy_r;
    link_addr_nxt = link_addr_r;
    link_data_nxt = link_data_r;
    dec_nxt       = dec_r;
    keep_nxt      = keep_r;
    mask_nxt      = mask_r;
    tc_nxt        = tc_r;
    dnmax_nxt     = dnmax_r;
    sof_pend_nxt  = sof_pend_r;
    sof_id_nxt    = sof_id_r;
    sof_data_nxt  = sof_data_r;
    fid_nxt       = '0;
    nocell_nxt    = 1'b0;

    // Handshakes of pending requests
    if (i_rel_gnt) begin
      rel = '0;
    end
    if (i_sof_gnt) begin
      sof_pend_nxt = 1'b0;
    end
    if (i_link_gnt) begin
      link_busy_nxt = 1'b0;
    end

    // Words written in order
    words = words + WIDX_W'(frame_written);

    // Link into the current cell
    if (!link_busy_r && link_need_r && spare_ok && busy_r) begin
      link_busy_nxt = 1'b1;
      link_addr_nxt = wcell_r;
      link_data_nxt = spare_id;
      link_need     = 1'b0;
    end

    // Decision for the frame being stored, whose cells so far are now
    // charged to its queues if it is kept
    if (note_cur) begin
      if (i_note.keep) begin
        owe  = owe + STORE_W'(held);
        held = '0;
      end
      dec_nxt   = 1'b1;
      keep_nxt  = i_note.keep;
      mask_nxt  = i_note.mask;
      tc_nxt    = i_note.tc;
      dnmax_nxt = i_note.nmax;
    end

    // Start of frame
    if (beat_v && i_beat.sof) begin
      in_frame_nxt = 1'b1;
      if (head_ok) begin
        take = 1'b1;
        busy = 1'b1;
        head = head_id;
        id_nxt = head_id;
        wcell = head_id;
        held = NCELL_W'(1);
        held_id[0] = head;
        len = '0;
        asm = '0;
        asm_cnt = '0;
        widx = '0;
        cells = NCELL_W'(1);
        words = '0;
        link_need = 1'b1;
        dec = 1'b0;
        keep = 1'b0;
        dec_nxt = 1'b0;
        keep_nxt = 1'b0;
        fid_nxt = '{valid: 1'b1, id: wcell};
        sof_pend_nxt = 1'b1;
        sof_id_nxt = wcell;
        sof_data_nxt = '{
            in_port: PORT_W'(PORT),
            rc_sec: i_stamp.rc.sec[1:0],
            rc_ns: i_stamp.rc.ns,
            rc_sub: i_stamp.rc.sub,
            rr_acc: i_stamp.rr_acc,
            tod_sec: i_stamp.tod.sec,
            tod_ns: i_stamp.tod.ns
        };
      end
    end

    // Bytes
    if (beat_v && busy) begin
      if ((asm_cnt == '0) && (widx[1:0] == 2'd0) && (widx != '0)) begin
        // Undecided frames stop at UNDECIDED_CELLS, kept ones at their
        // charge
        room = dec ? (keep && (cells < (note_cur ? i_note.nmax : dnmax_r))) :
                     (cells < NCELL_W'(UNDECIDED_CELLS));
        if (head_ok && !link_need && room) begin
          take      = 1'b1;
          wcell     = head_id;
          cells     = cells + NCELL_W'(1);
          link_need = 1'b1;
          if (dec) begin
            owe = owe + STORE_W'(1);
          end else begin
            held_id[held[UNDEC_W-1:0]] = wcell;
            held = held + NCELL_W'(1);
          end
        end else begin
          enter_fail = 1'b1;
        end
      end
      if (enter_fail) begin
        store_end  = 1'b1;
        store_err  = FERR_TRUNC;
        nocell_nxt = !(dec && !keep);
      end else begin
        asm[asm_cnt*8+:16] = i_beat.data;
        asm_cnt            = asm_cnt + (i_beat.hi_valid ? 5'd2 : 5'd1);
        len                = len + (i_beat.hi_valid ? LEN_W'(2) : LEN_W'(1));
        if ((asm_cnt >= 5'd16) || i_beat.eof) begin
          push      = 1'b1;
          push_data = asm;
          push_cell = wcell;
          push_widx = widx;
          widx      = widx + WIDX_W'(1);
          asm       = '0;
          asm_cnt   = '0;
        end
        // A stream filter's maximum SDU ends the frame like a jabber
        if (i_beat.eof) begin
          store_end = 1'b1;
          store_err = ((i_beat.err == FERR_NONE) && i_sdu_err) ? FERR_JABBER : i_beat.err;
        end
      end
    end

    if (beat_v && i_beat.eof) begin
      in_frame_nxt = 1'b0;
    end

    // End of storage: the unused cells stay with the port
    runt       = store_end && !dec && (len < LEN_W'(MIN_FRAME));
    // A frame of one beat ends in the cycle of its start, before id_r
    rec_new    = store_end && !runt;
    rec_id     = head;
    rec_len    = len;
    rec_err    = store_err;
    rec_words  = words;
    rec_back   = 1'b0;
    close      = store_end;
    close_runt = runt;
    if (store_end) begin
      busy      = 1'b0;
      words     = '0;
      link_need = 1'b0;
      if (dec && keep) begin
        rel.valid  = 1'b1;
        rel.mask   = note_cur ? i_note.mask : mask_r;
        rel.tc     = note_cur ? i_note.tc : tc_r;
        rel.excess = (note_cur ? i_note.nmax : dnmax_r) - cells;
      end else if (dec) begin
        rec_back = 1'b1;
        for (int k = 1; k < UNDEC; k++) begin
          ret_valid[RET_DROP+k-1] = (k < int'(cells));
          ret_id[RET_DROP+k-1]    = held_id[k];
        end
      end else if (runt) begin
        // A runt takes no decision and is never read, so its start record
        // is dropped if still waiting. A frame of MIN_FRAME bytes or more
        // takes longer than SOF_WAIT_BOUND cycles, so its record is always
        // written before its end.
        sof_pend_nxt = 1'b0;
        // A runt takes no status record either, so all its cells go back
        // at once. The two end records count on that, because a runt can
        // end three cycles after the frame before it.
        for (int k = 0; k < UNDEC; k++) begin
          ret_valid[RET_RUNT+k] = (k < int'(cells));
          ret_id[RET_RUNT+k]    = held_id[k];
        end
      end else begin
        old_end = 1'b1;
      end
      held = '0;
    end

    // Decision that arrives after the end of storage
    if (note_old) begin
      if (i_note.keep) begin
        owe        = owe + STORE_W'(old_cells);
        rel.valid  = 1'b1;
        rel.mask   = i_note.mask;
        rel.tc     = i_note.tc;
        rel.excess = i_note.nmax - old_cells;
      end else begin
        for (int k = 1; k < UNDEC; k++) begin
          ret_valid[RET_OLD+k-1] = (k < int'(old_cells));
          ret_id[RET_OLD+k-1]    = old_ids[k];
        end
        ret_valid[RET_OLD_HEAD] = !drop_kept;
        ret_id[RET_OLD_HEAD]    = old_id;
      end
    end
    rec_cells               = cells;
    rec_ids                 = held_id;

    // Head of a dropped frame once its status is recorded
    ret_valid[RET_END_BACK] = back;
    ret_id[RET_END_BACK]    = back_id;

    wcell_nxt               = wcell;
    held_nxt                = held;
    held_id_nxt             = held_id;
    busy_nxt                = busy;
    len_nxt                 = len;
    asm_nxt                 = asm;
    asm_cnt_nxt             = asm_cnt;
    widx_nxt                = widx;
    cells_nxt               = cells;
    words_nxt               = words;
    link_need_nxt           = link_need;
    rel_nxt                 = rel;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wcell_r     <= '0;
      held_r      <= '0;
      held_id_r   <= '0;
      in_frame_r  <= 1'b0;
      busy_r      <= 1'b0;
      id_r        <= '0;
      len_r       <= '0;
      asm_r       <= '0;
      asm_cnt_r   <= '0;
      widx_r      <= '0;
      cells_r     <= '0;
      words_r     <= '0;
      link_busy_r <= 1'b0;
      link_addr_r <= '0;
      link_data_r <= '0;
      link_need_r <= 1'b0;
      dec_r       <= 1'b0;
      keep_r      <= 1'b0;
      mask_r      <= '0;
      tc_r        <= '0;
      dnmax_r     <= '0;
      sof_pend_r  <= 1'b0;
      sof_id_r    <= '0;
      sof_data_r  <= '0;
      rel_r       <= '0;
      fid_r       <= '0;
      nocell_r    <= 1'b0;
    end else begin
      wcell_r     <= wcell_nxt;
      held_r      <= held_nxt;
      held_id_r   <= held_id_nxt;
      in_frame_r  <= in_frame_nxt;
      busy_r      <= busy_nxt;
      id_r        <= id_nxt;
      len_r       <= len_nxt;
      asm_r       <= asm_nxt;
      asm_cnt_r   <= asm_cnt_nxt;
      widx_r      <= widx_nxt;
      cells_r     <= cells_nxt;
      words_r     <= words_nxt;
      link_busy_r <= link_busy_nxt;
      link_addr_r <= link_addr_nxt;
      link_data_r <= link_data_nxt;
      link_need_r <= link_need_nxt;
      dec_r       <= dec_nxt;
      keep_r      <= keep_nxt;
      mask_r      <= mask_nxt;
      tc_r        <= tc_nxt;
      dnmax_r     <= dnmax_nxt;
      sof_pend_r  <= sof_pend_nxt;
      sof_id_r    <= sof_id_nxt;
      sof_data_r  <= sof_data_nxt;
      rel_r       <= rel_nxt;
      fid_r       <= fid_nxt;
      nocell_r    <= nocell_nxt;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [LEN_W-1:0] last_len;

  assign last_len = len_r + (i_beat.hi_valid ? LEN_W'(2) : LEN_W'(1));

  a_cell_at_sof :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (beat_v && i_beat.sof) |-> spare_ok);

  a_sof_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (beat_v && i_beat.sof) |-> !in_frame_r);

  // An undecided frame that ends always finds a free slot
  a_one_undecided :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (beat_v && i_beat.eof && busy_r && !dec_r && !note_cur && last_len >= LEN_W'(MIN_FRAME))
    |-> old_open);

  a_sof_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (beat_v && i_beat.sof) |-> (!sof_pend_r || i_sof_gnt));

  logic [WAIT_W-1:0] sof_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sof_wait_r <= '0;
    end else begin
      sof_wait_r <= (sof_pend_r && !i_sof_gnt) ? sof_wait_r + WAIT_W'(1) : '0;
    end
  end

  a_sof_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sof_wait_r < WAIT_W'(SOF_WAIT_BOUND));

  a_note_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_note.valid |-> (note_cur || note_old));

  a_excess_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (rel_r.valid && rel_r.mask != '0 && !i_rel_gnt) |=> (rel_r.mask == $past(
      rel_r.mask
  )));

  // Every cell of the partition is a spare, in an undecided frame, owed by
  // the free list or waiting to come back from a dropped frame
  int store_sum;

  assign store_sum = int'(spares) + int'(held_r) + int'(o_owed) + int'(heads) + int'(old_held);

  a_store_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) store_sum == SPARES);

  // A frame never waits for a spare at a cell boundary
  logic cell_due;
  logic cell_room;

  assign cell_due  = beat_v && busy_r && (asm_cnt_r == '0) && (widx_r[1:0] == 2'd0) && (widx_r != '0);
  assign cell_room = (dec_r || note_cur) ?
                     ((note_cur ? i_note.keep : keep_r) && (cells_r < (note_cur ? i_note.nmax : dnmax_r))) :
                     (cells_r < NCELL_W'(UNDECIDED_CELLS));

  a_store_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (cell_due && cell_room) |-> (spare_ok || i_alloc_gnt));

  // Frames short of MIN_FRAME take no decision
  a_runt_undecided :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (beat_v && i_beat.eof && busy_r && last_len < LEN_W'(MIN_FRAME)) |-> !dec_r && !note_cur);

  a_link_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_link_req && !i_link_gnt) |=> (o_link_req && $stable(
      o_link_addr
  ) && $stable(
      o_link_data
  )));

  a_stamp_with_sof :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (beat_v && i_beat.sof) |-> i_stamp.valid);

  a_no_reject_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_ready |-> !i_beat.valid);
`endif

endmodule
