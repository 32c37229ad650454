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

    // Bank write
    output bank_req_t              o_bank_req,
    output logic      [WORD_W-1:0] o_bank_data,
    input  logic                   i_bank_gnt,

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

    // Decision outcome and follow-up
    input  dec_note_t i_note,
    output rel_t      o_rel,
    input  logic      i_rel_gnt,

    // Cells the free list owes the store
    output logic [STORE_W-1:0] o_owed,

    output logic o_nocell
);

  localparam int STAGE = 3;
  localparam int SPARES = STORE_CELLS;
  localparam int UNDEC = UNDECIDED_CELLS;
  localparam int UNDEC_W = $clog2(UNDEC + 1);

  // Owner of a staged word
  typedef enum logic [1:0] {
    OWN_FRAME = 2'd0,
    OWN_END   = 2'd1,
    OWN_RUNT  = 2'd2
  } own_e;

  // ===========================================================================
  // State
  // ===========================================================================

  logic      [    SPARES-1:0][CELL_W-1:0] spare_r;
  logic      [    SPARES-1:0]             spare_ok_r;
  logic      [    CELL_W-1:0]             wcell_r;
  logic      [   NCELL_W-1:0]             held_r;
  logic      [     UNDEC-1:0][CELL_W-1:0] held_id_r;
  logic      [   STORE_W-1:0]             owed_r;

  logic                                   in_frame_r;
  logic                                   busy_r;
  logic      [    CELL_W-1:0]             id_r;
  logic      [     LEN_W-1:0]             len_r;
  logic      [    WORD_W-1:0]             asm_r;
  logic      [           4:0]             asm_cnt_r;
  logic      [    WIDX_W-1:0]             widx_r;
  logic      [   NCELL_W-1:0]             cells_r;
  logic      [    WIDX_W-1:0]             words_r;

  logic      [     STAGE-1:0][WORD_W-1:0] st_data_r;
  logic      [     STAGE-1:0][CELL_W-1:0] st_cell_r;
  logic      [     STAGE-1:0][WIDX_W-1:0] st_widx_r;
  own_e      [     STAGE-1:0]             st_own_r;
  logic      [           1:0]             st_cnt_r;
  logic                                   req_on_r;

  logic                                   link_busy_r;
  logic      [    CELL_W-1:0]             link_addr_r;
  logic      [    CELL_W-1:0]             link_data_r;
  logic                                   link_need_r;

  logic                                   dec_r;
  logic                                   keep_r;
  logic      [NUM_BPORTS-1:0]             mask_r;
  logic      [      TC_W-1:0]             tc_r;
  logic      [   NCELL_W-1:0]             dnmax_r;

  logic      [ OLD_SLOTS-1:0]             old_v_r;
  logic      [ OLD_SLOTS-1:0][CELL_W-1:0] old_id_r;
  logic      [ OLD_SLOTS-1:0][NCELL_W-1:0] old_cells_r;
  logic      [ OLD_SLOTS-1:0][UNDEC-1:0][CELL_W-1:0] old_ids_r;

  // The head cell of a dropped frame goes back to the store once its status
  // is recorded, because the head names the frame
  logic                                   end_back_r;
  logic      [    CELL_W-1:0]             end_back_id_r;
  logic                                   old_back_r;
  logic      [    CELL_W-1:0]             old_back_id_r;

  logic                                   end_r;
  logic      [    CELL_W-1:0]             end_id_r;
  logic      [     LEN_W-1:0]             end_len_r;
  ferr_e                                  end_err_r;
  logic      [    WIDX_W-1:0]             end_words_r;

  logic                                   sof_pend_r;
  logic      [    CELL_W-1:0]             sof_id_r;
  desc_sof_t                              sof_data_r;

  rel_t                                   rel_r;
  frame_id_t                              fid_r;
  wr_fin_t                                fin_r;
  logic                                   nocell_r;

  // ===========================================================================
  // Requests
  // ===========================================================================

  logic                                   head_first;
  logic                                   bank_block;
  logic                                   end_staged;

  // The first word of a cell waits for the link into that cell, so a reader
  // that finds the word written also finds the link.
  assign head_first = (st_widx_r[0][1:0] == 2'd0) && (st_widx_r[0] != '0);
  assign bank_block = head_first && link_busy_r && !req_on_r;

  // The status waits until every staged word of its frame is written
  always_comb begin
    end_staged = 1'b0;
    for (int i = 0; i < STAGE; i++) begin
      if ((2'(i) < st_cnt_r) && (st_own_r[i] == OWN_END)) begin
        end_staged = 1'b1;
      end
    end
  end

  always_comb begin
    o_bank_req       = '0;
    o_bank_req.valid = (st_cnt_r != '0) && !bank_block;
    o_bank_req.first = 1'b0;
    o_bank_req.we    = 1'b1;
    o_bank_req.bank  = bank_of(PORT_W'(PORT), (LEN_W - 4)'(st_widx_r[0]));
    o_bank_req.addr  = st_cell_r[0];
    o_bank_data      = st_data_r[0];
  end

  assign o_link_req        = link_busy_r;
  assign o_link_addr       = link_addr_r;
  assign o_link_data       = link_data_r;

  // The store is refilled only for cells that have left it, either charged
  // to a queue at their frame's decision or taken by an admitted frame. The
  // cells of undecided frames stay in the store's partition, and those of a
  // dropped frame come back to it. Spares are taken from index 0 and
  // refilled at the top.
  assign o_alloc_req       = (owed_r != '0);
  assign o_alloc_pair      = (owed_r > STORE_W'(1));
  assign o_owed            = owed_r;

  assign o_sof_req         = sof_pend_r;
  assign o_sof_id          = sof_id_r;
  assign o_sof_data        = sof_data_r;

  assign o_stat_req        = end_r && !end_staged;
  assign o_stat_id         = end_id_r;
  assign o_stat_data.len   = end_len_r;
  assign o_stat_data.err   = end_err_r;

  assign o_prog.active     = busy_r;
  assign o_prog.id         = id_r;
  assign o_prog.words      = words_r;
  assign o_prog_end.active = end_r;
  assign o_prog_end.id     = end_id_r;
  assign o_prog_end.words  = end_words_r;
  assign o_fin             = fin_r;

  assign o_rel             = rel_r;
  assign o_frame_id = fid_r;
  assign o_nocell   = nocell_r;

  // ===========================================================================
  // Frame storage
  // ===========================================================================

  typedef struct packed {
    logic [SPARES-1:0]             ok;
    logic [SPARES-1:0][CELL_W-1:0] id;
  } store_t;

  // One cell back into the first missing spare
  function automatic store_t store_back(input store_t store, input logic [CELL_W-1:0] id);
    store_t next;
    logic   done;
    next = store;
    done = 1'b0;
    for (int k = 0; k < SPARES; k++) begin
      if (!store.ok[k] && !done) begin
        done          = 1'b1;
        next.id[k]    = id;
        next.ok[k]    = 1'b1;
      end
    end
    return next;
  endfunction

  logic                 beat_v;
  logic                 note_cur;
  logic                 note_old;
  logic [OLD_SLOTS-1:0] old_hit;
  logic [OLD_SLOTS-1:0] old_open;
  logic [    OLD_W-1:0] old_at;
  logic [    OLD_W-1:0] old_put;
  logic [  NCELL_W-1:0] old_cells;

  assign beat_v   = i_ready && i_beat.valid && (in_frame_r || i_beat.sof);
  assign note_cur = i_note.valid && busy_r && (i_note.id == id_r);
  assign note_old = i_note.valid && !note_cur && (old_hit != '0);

  // Ended frames waiting for their decision, found by id. A slot freed by a
  // decision can take a new frame in the same cycle.
  always_comb begin
    old_at    = '0;
    old_put   = '0;
    old_cells = '0;
    for (int k = 0; k < OLD_SLOTS; k++) begin
      old_hit[k] = old_v_r[k] && (old_id_r[k] == i_note.id);
    end
    for (int k = OLD_SLOTS - 1; k >= 0; k--) begin
      if (old_hit[k]) begin
        old_at    = OLD_W'(k);
        old_cells = old_cells_r[k];
      end
    end
    old_open = ~old_v_r | (note_old ? old_hit : '0);
    for (int k = OLD_SLOTS - 1; k >= 0; k--) begin
      if (old_open[k]) begin
        old_put = OLD_W'(k);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < SPARES; k++) begin
        spare_r[k] <= CELL_W'(SPARES * PORT + k);
      end
      spare_ok_r  <= '1;
      wcell_r     <= '0;
      held_r      <= '0;
      held_id_r   <= '0;
      owed_r      <= '0;
      in_frame_r  <= 1'b0;
      busy_r      <= 1'b0;
      id_r        <= '0;
      len_r       <= '0;
      asm_r       <= '0;
      asm_cnt_r   <= '0;
      widx_r      <= '0;
      cells_r     <= '0;
      words_r     <= '0;
      st_data_r   <= '0;
      st_cell_r   <= '0;
      st_widx_r   <= '0;
      st_own_r    <= {STAGE{OWN_FRAME}};
      st_cnt_r    <= '0;
      req_on_r    <= 1'b0;
      link_busy_r <= 1'b0;
      link_addr_r <= '0;
      link_data_r <= '0;
      link_need_r <= 1'b0;
      dec_r       <= 1'b0;
      keep_r      <= 1'b0;
      mask_r      <= '0;
      tc_r        <= '0;
      dnmax_r     <= '0;
      old_v_r     <= '0;
      old_id_r    <= '0;
      old_cells_r <= '0;
      old_ids_r   <= '0;
      end_back_r    <= 1'b0;
      end_back_id_r <= '0;
      old_back_r    <= 1'b0;
      old_back_id_r <= '0;
      end_r       <= 1'b0;
      end_id_r    <= '0;
      end_len_r   <= '0;
      end_err_r   <= FERR_NONE;
      end_words_r <= '0;
      sof_pend_r  <= 1'b0;
      sof_id_r    <= '0;
      sof_data_r  <= '0;
      rel_r       <= '0;
      fid_r       <= '0;
      fin_r       <= '0;
      nocell_r    <= 1'b0;
    end else begin
      logic  [ SPARES-1:0][CELL_W-1:0] spare;
      logic  [ SPARES-1:0]             spare_ok;
      logic                            filled;
      logic  [ CELL_W-1:0]             wcell;
      logic  [NCELL_W-1:0]             held;
      logic  [  UNDEC-1:0][CELL_W-1:0] held_id;
      logic  [STORE_W-1:0]             owed;
      logic  [ CELL_W-1:0]             head;
      logic                            room;
      logic                            busy;
      logic  [  LEN_W-1:0]             len;
      logic  [ WORD_W-1:0]             asm;
      logic  [        4:0]             asm_cnt;
      logic  [ WIDX_W-1:0]             widx;
      logic  [NCELL_W-1:0]             cells;
      logic  [ WIDX_W-1:0]             words;
      logic  [  STAGE-1:0][WORD_W-1:0] st_data;
      logic  [  STAGE-1:0][CELL_W-1:0] st_cell;
      logic  [  STAGE-1:0][WIDX_W-1:0] st_widx;
      own_e  [  STAGE-1:0]             st_own;
      logic  [        1:0]             st_cnt;
      logic                            link_need;
      logic                            dec;
      logic                            keep;
      logic                            store_end;
      logic                            runt;
      ferr_e                           store_err;
      logic                            enter_fail;
      logic                            granted_end;
      logic                            old_end;
      rel_t                            rel;
      logic                            end_back;

      spare      = spare_r;
      spare_ok   = spare_ok_r;
      wcell      = wcell_r;
      held       = held_r;
      held_id    = held_id_r;
      owed       = owed_r;
      head       = id_r;
      room       = 1'b0;
      busy       = busy_r;
      len        = len_r;
      asm        = asm_r;
      asm_cnt    = asm_cnt_r;
      widx       = widx_r;
      cells      = cells_r;
      words      = words_r;
      st_data    = st_data_r;
      st_cell    = st_cell_r;
      st_widx    = st_widx_r;
      st_own     = st_own_r;
      st_cnt     = st_cnt_r;
      link_need  = link_need_r;
      dec        = dec_r || note_cur;
      keep       = note_cur ? i_note.keep : keep_r;
      store_end  = 1'b0;
      store_err  = FERR_NONE;
      enter_fail = 1'b0;
      old_end    = 1'b0;
      rel        = rel_r;
      end_back   = 1'b0;
      fid_r    <= '0;
      fin_r    <= '0;
      nocell_r <= 1'b0;

      // Handshakes of pending requests
      if (i_rel_gnt) begin
        rel = '0;
      end
      if (i_sof_gnt) begin
        sof_pend_r <= 1'b0;
      end
      if (i_link_gnt) begin
        link_busy_r <= 1'b0;
      end

      // Bank write done
      granted_end = 1'b0;
      if (i_bank_gnt) begin
        for (int i = 0; i < STAGE - 1; i++) begin
          st_data[i] = st_data[i+1];
          st_cell[i] = st_cell[i+1];
          st_widx[i] = st_widx[i+1];
          st_own[i]  = st_own[i+1];
        end
        st_cnt = st_cnt - 2'd1;
        if (st_own_r[0] == OWN_END) begin
          granted_end = 1'b1;
        end else if (st_own_r[0] == OWN_FRAME) begin
          words = words + WIDX_W'(1);
        end
      end
      req_on_r <= o_bank_req.valid && !i_bank_gnt;

      // Allocation, first missing spare first
      filled = 1'b0;
      for (int k = 0; k < SPARES; k++) begin
        if (i_alloc_gnt && !spare_ok_r[k] && !filled) begin
          filled      = 1'b1;
          spare[k]    = i_alloc_id;
          spare_ok[k] = 1'b1;
          if (i_alloc_two && o_alloc_pair && (k + 1 < SPARES)) begin
            spare[k+1]    = i_alloc_id2;
            spare_ok[k+1] = 1'b1;
          end
        end
      end
      if (i_alloc_gnt) begin
        owed = owed - ((i_alloc_two && o_alloc_pair) ? STORE_W'(2) : STORE_W'(1));
      end

      // Link into the current cell
      if (!link_busy_r && link_need_r && spare_ok_r[0] && busy_r) begin
        link_busy_r <= 1'b1;
        link_addr_r <= wcell_r;
        link_data_r <= spare_r[0];
        link_need = 1'b0;
      end

      // Decision for the frame being stored, whose cells so far are now
      // charged to its queues if it is kept
      if (note_cur) begin
        if (i_note.keep) begin
          owed = owed + STORE_W'(held);
          held = '0;
        end
        dec_r   <= 1'b1;
        keep_r  <= i_note.keep;
        mask_r  <= i_note.mask;
        tc_r    <= i_note.tc;
        dnmax_r <= i_note.nmax;
      end

      // Start of frame
      if (beat_v && i_beat.sof) begin
        in_frame_r <= 1'b1;
        if (spare_ok[0]) begin
          busy = 1'b1;
          head      = spare[0];
          id_r <= spare[0];
          wcell     = spare[0];
          spare      = spare >> CELL_W;
          spare_ok   = spare_ok >> 1;
          held       = NCELL_W'(1);
          held_id[0] = head;
          len       = '0;
          asm       = '0;
          asm_cnt   = '0;
          widx      = '0;
          cells     = NCELL_W'(1);
          words     = '0;
          link_need = 1'b1;
          dec       = 1'b0;
          keep      = 1'b0;
          dec_r <= 1'b0;
          keep_r <= 1'b0;
          fid_r <= '{valid: 1'b1, id: wcell};
          sof_pend_r <= 1'b1;
          sof_id_r <= wcell;
          sof_data_r <= '{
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
          if (spare_ok[0] && !link_need && room) begin
            wcell     = spare[0];
            spare     = spare >> CELL_W;
            spare_ok  = spare_ok >> 1;
            cells     = cells + NCELL_W'(1);
            link_need = 1'b1;
            if (dec) begin
              owed = owed + STORE_W'(1);
            end else begin
              held_id[held[UNDEC_W-1:0]] = wcell;
              held = held + NCELL_W'(1);
            end
          end else begin
            enter_fail = 1'b1;
          end
        end
        if (enter_fail) begin
          store_end = 1'b1;
          store_err = FERR_TRUNC;
          nocell_r <= !(dec && !keep);
        end else begin
          asm[asm_cnt*8+:16] = i_beat.data;
          asm_cnt            = asm_cnt + (i_beat.hi_valid ? 5'd2 : 5'd1);
          len                = len + (i_beat.hi_valid ? LEN_W'(2) : LEN_W'(1));
          if ((asm_cnt >= 5'd16) || i_beat.eof) begin
            st_data[st_cnt] = asm;
            st_cell[st_cnt] = wcell;
            st_widx[st_cnt] = widx;
            st_own[st_cnt]  = OWN_FRAME;
            st_cnt          = st_cnt + 2'd1;
            widx            = widx + WIDX_W'(1);
            asm             = '0;
            asm_cnt         = '0;
          end
          // A stream filter's maximum SDU ends the frame like a jabber
          if (i_beat.eof) begin
            store_end = 1'b1;
            store_err = ((i_beat.err == FERR_NONE) && i_sdu_err) ? FERR_JABBER : i_beat.err;
          end
        end
      end

      if (beat_v && i_beat.eof) begin
        in_frame_r <= 1'b0;
      end

      // End of storage: the unused cells stay with the port
      runt = store_end && !dec && (len < LEN_W'(MIN_FRAME));
      if (store_end && !runt) begin
        end_r       <= 1'b1;
        // A frame of one beat ends in the cycle of its start, before id_r
        end_id_r    <= head;
        end_len_r   <= len;
        end_err_r   <= store_err;
        end_words_r <= words;
      end else if (granted_end) begin
        end_words_r <= end_words_r + WIDX_W'(1);
      end
      if (store_end) begin
        busy      = 1'b0;
        words     = '0;
        link_need = 1'b0;
        for (int i = 0; i < STAGE; i++) begin
          if (st_own[i] == OWN_FRAME) begin
            st_own[i] = runt ? OWN_RUNT : OWN_END;
          end
        end
        if (dec && keep) begin
          rel.valid  = 1'b1;
          rel.mask   = note_cur ? i_note.mask : mask_r;
          rel.tc     = note_cur ? i_note.tc : tc_r;
          rel.excess = (note_cur ? i_note.nmax : dnmax_r) - cells;
        end else if (dec) begin
          end_back = 1'b1;
        end else if (runt) begin
          // A runt takes no decision and is never read, so its start record
          // is dropped if still waiting. A frame of MIN_FRAME bytes or more
          // takes longer than SOF_WAIT_BOUND cycles, so its record is always
          // written before its end.
          sof_pend_r <= 1'b0;
          // A runt takes no status record either, so all its cells go back
          // at once. It can end three cycles behind a frame whose status
          // still waits, and a record of its own would replace that one.
          for (int k = 0; k < UNDEC; k++) begin
            if (k < int'(cells)) begin
              {spare_ok, spare} = store_back({spare_ok, spare}, held_id[k]);
            end
          end
        end else begin
          old_end = 1'b1;
        end
        held = '0;
      end

      // Decision that arrives after the end of storage
      if (note_old) begin
        old_v_r[old_at] <= 1'b0;
        if (i_note.keep) begin
          owed       = owed + STORE_W'(old_cells);
          rel.valid  = 1'b1;
          rel.mask   = i_note.mask;
          rel.tc     = i_note.tc;
          rel.excess = i_note.nmax - old_cells;
        end else begin
          for (int k = 1; k < UNDEC; k++) begin
            if (k < int'(old_cells)) begin
              {spare_ok, spare} = store_back({spare_ok, spare}, old_ids_r[old_at][k]);
            end
          end
          if (end_r && (end_id_r == old_id_r[old_at])) begin
            old_back_r    <= 1'b1;
            old_back_id_r <= old_id_r[old_at];
          end else begin
            {spare_ok, spare} = store_back({spare_ok, spare}, old_id_r[old_at]);
          end
        end
      end
      if (old_end) begin
        old_v_r[old_put]     <= 1'b1;
        old_id_r[old_put]    <= head;
        old_cells_r[old_put] <= cells;
        old_ids_r[old_put]   <= held_id;
      end

      // Dropped frames back to the store, the heads after their status
      if (old_back_r && !(end_r && (end_id_r == old_back_id_r))) begin
        old_back_r <= 1'b0;
        {spare_ok, spare} = store_back({spare_ok, spare}, old_back_id_r);
      end
      if (end_back_r && o_stat_req && i_stat_gnt) begin
        end_back_r <= 1'b0;
        {spare_ok, spare} = store_back({spare_ok, spare}, end_back_id_r);
      end
      if (end_back) begin
        for (int k = 1; k < UNDEC; k++) begin
          if (k < int'(cells)) begin
            {spare_ok, spare} = store_back({spare_ok, spare}, held_id[k]);
          end
        end
        end_back_r    <= 1'b1;
        end_back_id_r <= held_id[0];
      end

      // Status recorded
      if (o_stat_req && i_stat_gnt) begin
        if (!store_end || runt) begin
          end_r <= 1'b0;
        end
        fin_r <= '{valid: 1'b1, id: end_id_r, len: end_len_r, err: end_err_r};
      end

      spare_r     <= spare;
      spare_ok_r  <= spare_ok;
      wcell_r     <= wcell;
      held_r      <= held;
      held_id_r   <= held_id;
      owed_r      <= owed;
      busy_r      <= busy;
      len_r       <= len;
      asm_r       <= asm;
      asm_cnt_r   <= asm_cnt;
      widx_r      <= widx;
      cells_r     <= cells;
      words_r     <= words;
      st_data_r   <= st_data;
      st_cell_r   <= st_cell;
      st_widx_r   <= st_widx;
      st_own_r    <= st_own;
      st_cnt_r    <= st_cnt;
      link_need_r <= link_need;
      rel_r       <= rel;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [LEN_W-1:0] last_len;

  assign last_len = len_r + (i_beat.hi_valid ? LEN_W'(2) : LEN_W'(1));

  a_stage_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (beat_v && busy_r) |-> (st_cnt_r < 2'(STAGE) || i_bank_gnt));

  // Spares are used and refilled in order
  a_spares_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (spare_ok_r & (spare_ok_r + 1'b1)) == '0);

  // Two cells at once only where two are missing
  a_pair_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_alloc_gnt && i_alloc_two && o_alloc_pair) |-> !spare_ok_r[SPARES-2] && !spare_ok_r[SPARES-1]);

  a_cell_at_sof :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (beat_v && i_beat.sof) |-> spare_ok_r[0]);

  a_sof_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (beat_v && i_beat.sof) |-> !in_frame_r);

  // A frame that takes a status record finds the last one written
  a_one_ending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (beat_v && i_beat.eof && busy_r && (dec_r || note_cur || (last_len >= LEN_W'(MIN_FRAME))))
    |-> (!end_r || (o_stat_req && i_stat_gnt)));

  // An end record stays until its status is written, because a reader that
  // follows the frame learns its end only from that status
  a_end_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (end_r && !(o_stat_req && i_stat_gnt)) |=>
    (end_r && $stable(end_id_r) && $stable(end_len_r) && $stable(end_err_r)));

  // An undecided frame that ends always finds a free slot
  a_one_undecided :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (beat_v && i_beat.eof && busy_r && !dec_r && !note_cur && last_len >= LEN_W'(MIN_FRAME))
    |-> (old_open != '0));

  // A decision matches at most one waiting frame
  a_old_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(old_hit) <= 1);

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

  always_comb begin
    store_sum = $countones(spare_ok_r) + int'(held_r) + int'(owed_r) + int'(end_back_r) +
                int'(old_back_r);
    for (int k = 0; k < OLD_SLOTS; k++) begin
      if (old_v_r[k]) begin
        store_sum += int'(old_cells_r[k]);
      end
    end
  end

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
    (cell_due && cell_room) |-> (spare_ok_r[0] || i_alloc_gnt));

  a_back_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (note_old && !i_note.keep && end_r && (end_id_r == old_id_r[old_at])) |-> !old_back_r);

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
