// =============================================================================
// zt_corr_lane.sv : one-step editor and FCS regeneration for one port
// =============================================================================

module zt_corr_lane
  import zt_pkg::*;
  import zt_corr_pkg::*;
#(
  parameter int PORT = 0
) (
  input  logic                        i_clk,
  input  logic                        i_rst_n,

  input  timebus_t                    i_timebus,
  input  logic signed [RR_STEP_W-1:0] i_rr_step,
  input  port_cfg_t [NUM_BPORTS-1:0]  i_port_cfg,
  input  logic [PORT_W-1:0]           i_gm_port,
  input  logic [EPS_W-1:0]            i_rr_eps,

  // Selection
  input  eg_grant_t                   i_grant,
  output logic                        o_sel_req,

  // Frame sources
  input  eg_word_t                    i_eg_word,
  input  desc_t                       i_eg_desc,
  output logic                        o_eg_ready,
  input  eg_word_t                    i_local_word,
  input  desc_t                       i_local_desc,
  output logic                        o_local_ready,

  // MAC
  output tx_beat_t                    o_tx_beat,
  input  logic                        i_tx_ready,
  input  tx_commit_t                  i_tx_commit,
  input  tx_stamp_t                   i_tx_stamp,

  output host_ts_t                    o_host_ts,
  output tx_stamp_t                   o_local_stamp,

  // Two-step table
  output ts_ins_t                     o_ins,
  input  logic                        i_ins_gnt,
  output ts_lkp_req_t                 o_lkp,
  input  ts_lkp_rsp_t                 i_lkp_rsp,

  output port_evt_t                   o_evt,
  output class_evt_t                  o_class_evt
);

  // ===========================================================================
  // Selection and intake
  // ===========================================================================

  logic                   sel_req_r;
  logic                   in_busy_r;
  logic                   in_src_r;
  logic [TC_W-1:0]        in_tc_r;
  logic [LEN_W-1:0]       in_max_sdu_r;
  logic                   in_drain_r;
  logic                   in_over;
  logic                   in_ts_drop;
  logic                   push_eof;
  logic [4:0]             push_nbytes;
  logic [POS_W-1:0]       in_end;
  logic                   in_slot_r;
  logic [WIDX_W-1:0]      in_widx_r;
  logic [LA_PTR_W-1:0]    la_count_r;
  logic                   in_space;
  eg_word_t               in_word;
  desc_t                  in_desc;
  logic                   in_take;
  logic                   in_push;
  logic [WIDX_W-1:0]      in_widx;
  slot_desc_t             in_summary;

  assign in_word       = in_src_r ? i_local_word : i_eg_word;
  assign in_desc       = in_src_r ? i_local_desc : i_eg_desc;
  assign in_space      = (la_count_r != LA_PTR_W'(LA_DEPTH));
  assign o_eg_ready    = in_busy_r && !in_src_r && in_space;
  assign o_local_ready = in_busy_r && in_src_r && in_space;
  assign in_take       = in_busy_r && in_space && in_word.valid;
  assign in_push       = in_take && !in_word.skip && !in_drain_r;
  assign in_widx       = in_word.sof ? '0 : in_widx_r;
  assign o_sel_req     = sel_req_r;

  // ===========================================================================
  // Slots
  // ===========================================================================

  slot_desc_t [SLOTS-1:0]        slot_r;
  logic       [SLOTS-1:0]        slot_valid_r;
  logic       [SLOTS-1:0][63:0]  old_corr_r;
  logic       [SLOTS-1:0][7:0]   corr_got_r;
  logic       [SLOTS-1:0][15:0]  comp_old_r;
  logic       [SLOTS-1:0][1:0]   comp_got_r;
  logic       [SLOTS-1:0][POS_W-1:0] fcs_pos_r;
  logic       [SLOTS-1:0]        len_known_r;
  logic       [SLOTS-1:0]        bad_r;
  logic       [SLOTS-1:0]        abort_r;
  logic       [SLOTS-1:0]        wait_r;
  logic       [SLOTS-1:0]        trunc_r;

  // Follow_Up lookup, sent as soon as the first word of the copy is offered
  logic                          lkp_slot;
  logic                          lkp_late;
  logic                          ans_hit;
  logic       [CORR_W-1:0]       ans_corr;
  logic                          ans_here;
  logic                          sof_follow;
  slot_desc_t                    in_slot_desc;

  // Field bytes taken from the arriving word
  // Only positions are read
  /* verilator lint_off UNUSEDSIGNAL */
  slot_desc_t                    word_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [POS_W-1:0]        word_base;
  logic       [7:0]              corr_hit;
  logic       [7:0][7:0]         corr_byte;
  logic       [1:0]              comp_hit;
  logic       [1:0][7:0]         comp_byte;

  always_comb begin
    word_desc = in_word.sof ? in_summary : slot_r[in_slot_r];
    word_base = {1'b0, in_widx, 4'd0};
    for (int k = 0; k < 8; k++) begin
      logic [POS_W-1:0] rel;
      rel          = word_desc.corr_pos + POS_W'(k) - word_base;
      corr_hit[k]  = (rel < POS_W'(WORD_BYTES));
      corr_byte[k] = in_word.data[8*rel[3:0] +: 8];
    end
    for (int k = 0; k < 2; k++) begin
      logic [POS_W-1:0] rel;
      rel          = word_desc.comp_pos + POS_W'(k) - word_base;
      comp_hit[k]  = (rel < POS_W'(WORD_BYTES));
      comp_byte[k] = in_word.data[8*rel[3:0] +: 8];
    end
  end

  zt_corr_sum u_sum (
    .i_desc     (in_desc),
    .i_local_src(in_src_r),
    .i_tc       (in_tc_r),
    .i_gm_lane  (i_gm_port == PORT_W'(PORT)),
    .o_summary  (in_summary)
  );

  assign sof_follow = in_push && in_word.sof && in_summary.fu_lookup;

  zt_corr_lkp #(
    .PORT (PORT)
  ) u_lkp (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_offer    (in_busy_r && in_word.valid && in_word.sof && !in_word.skip &&
                 in_summary.fu_lookup),
    .i_take     (sof_follow),
    .i_key      (in_summary.key),
    .i_slot     (in_slot_r),
    .o_lkp      (o_lkp),
    .i_lkp_rsp  (i_lkp_rsp),
    .o_ans_here (ans_here),
    .o_ans_hit  (ans_hit),
    .o_ans_corr (ans_corr),
    .o_late     (lkp_late),
    .o_slot     (lkp_slot)
  );

  always_comb begin
    in_slot_desc = in_summary;
    if (in_summary.fu_lookup && ans_here && ans_hit) begin
      in_slot_desc.corr      = in_summary.edit_ok;
      in_slot_desc.cks_zero  = in_summary.edit_v4;
      in_slot_desc.comp_edit = in_summary.edit_v6;
      in_slot_desc.ts_value  = ans_corr;
    end
  end

  // A Delay_Resp that missed at ingress is dropped here in two-step mode
  assign in_ts_drop = in_desc.ptp.ts_lookup && (in_desc.ptp.msg_type == PTP_DELAY_RESP) &&
                      !in_desc.ts_hit && in_desc.ptp.mode.two_step;

  // Truncation at queueMaxSDU, the last byte sent is byte MAX_SDU - 1
  assign in_end      = word_base + POS_W'(in_word.nbytes);
  assign in_over     = (in_max_sdu_r != '0) &&
                       ((in_end > POS_W'(in_max_sdu_r)) ||
                        ((in_end == POS_W'(in_max_sdu_r)) && !in_word.eof));
  assign push_eof    = in_word.eof || in_over;
  assign push_nbytes = in_over ? 5'(POS_W'(in_max_sdu_r) - word_base) : in_word.nbytes;

  // ===========================================================================
  // Look-ahead
  // ===========================================================================

  la_entry_t [LA_DEPTH-1:0] la_r;
  la_entry_t [(1 << LA_PTR_W)-1:0] la_of;
  logic [LA_PTR_W-1:0]      la_wr_r;
  logic [LA_PTR_W-1:0]      la_rd_r;
  logic                     pop;

  function automatic logic [LA_PTR_W-1:0] la_next(input logic [LA_PTR_W-1:0] ptr);
    return (ptr == LA_PTR_W'(LA_DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge i_clk) begin
    if (in_push) begin
      la_r[la_wr_r].data   <= in_word.data;
      la_r[la_wr_r].sof    <= in_word.sof;
      la_r[la_wr_r].eof    <= push_eof;
      la_r[la_wr_r].nbytes <= push_nbytes;
      la_r[la_wr_r].slot   <= in_slot_r;
      la_r[la_wr_r].widx   <= in_widx;
    end
  end

  // ===========================================================================
  // Beat formation
  // ===========================================================================

  la_entry_t              head;
  // Only edit fields are read
  /* verilator lint_off UNUSEDSIGNAL */
  slot_desc_t             head_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   head_valid;
  logic                   head_abort;
  logic                   head_last;
  logic [2:0]             beat_pos_r;
  logic [POS_W-1:0]       byte_pos;
  logic [1:0][7:0]        form_byte;
  logic [1:0]             in_corr;
  logic [1:0]             in_comp;
  logic [1:0]             in_fcs;
  logic [1:0][1:0]        fcs_idx;
  logic                   fields_ready;
  logic                   fcs_safe;
  logic                   can_form;
  logic                   discard;
  logic                   hi_valid;

  // Edit results, owned by the frame last committed
  logic                   calc_slot_r;
  logic [63:0]            new_corr;
  logic                   new_valid;
  logic [15:0]            comp_new;
  logic                   comp_new_valid;

  always_comb begin
    la_of = '0;
    for (int k = 0; k < LA_DEPTH; k++) begin
      la_of[k] = la_r[k];
    end
    head       = la_of[la_rd_r];
    head_desc  = slot_r[head.slot];
    head_valid = (la_count_r != '0);
    head_abort = abort_r[head.slot];
  end

  zt_corr_form u_form (
    .i_head      (head),
    .i_head_desc (head_desc),
    .i_beat_pos  (beat_pos_r),
    .i_fcs_pos   (fcs_pos_r[head.slot]),
    .i_len_known (len_known_r[head.slot]),
    .i_new_corr  (new_corr),
    .i_comp_new  (comp_new),
    .o_head_last (head_last),
    .o_hi_valid  (hi_valid),
    .o_byte_pos  (byte_pos),
    .o_form_byte (form_byte),
    .o_in_corr   (in_corr),
    .o_in_comp   (in_comp),
    .o_in_fcs    (in_fcs),
    .o_fcs_idx   (fcs_idx)
  );

  always_comb begin
    // A beat leaves only with its edits known. Without the end of frame in
    // hand, a byte may leave only if four more bytes are known to follow.
    fields_ready = (!(|in_corr) || (new_valid && calc_slot_r == head.slot)) &&
                   (!(|in_comp) || (comp_new_valid && calc_slot_r == head.slot));
    fcs_safe     = len_known_r[head.slot] ||
                   (in_busy_r && in_slot_r == head.slot &&
                    (byte_pos + POS_W'(5) <= {1'b0, in_widx_r, 4'd0}));
    can_form     = head_valid && !head_abort && !wait_r[head.slot] && fields_ready && fcs_safe;
    discard      = head_valid && head_abort;
  end

  // ===========================================================================
  // Output pipeline
  // ===========================================================================

  form_beat_t form_r;
  form_beat_t form_nxt;
  tx_beat_t   beat_r;
  logic       beat_slot_r;
  logic       beat_consume;
  logic       beat_take;
  logic       underrun;
  logic       form_load;

  assign beat_consume = beat_r.valid && i_tx_ready;
  assign beat_take    = form_r.valid && (!beat_r.valid || beat_consume);
  assign underrun     = beat_consume && !beat_r.eof && !form_r.valid;
  assign form_load    = can_form && (!form_r.valid || beat_take) && !underrun;
  assign pop          = (form_load && head_last) || discard;

  always_comb begin
    form_nxt = form_r;
    if (beat_take) begin
      form_nxt.valid = 1'b0;
    end
    if (form_load) begin
      form_nxt.valid     = 1'b1;
      form_nxt.sof       = head.sof && (beat_pos_r == '0);
      form_nxt.eof       = head.eof && head_last;
      form_nxt.hi_valid  = hi_valid;
      form_nxt.data      = {form_byte[1], form_byte[0]};
      form_nxt.slot      = head.slot;
      form_nxt.fcs       = in_fcs;
      form_nxt.fcs_idx0  = fcs_idx[0];
      form_nxt.fcs_idx1  = fcs_idx[1];
      form_nxt.bad       = bad_r[head.slot];
      form_nxt.corr      = head_desc.corr;
      form_nxt.event_msg = head_desc.event_msg;
      form_nxt.trunc     = trunc_r[head.slot];
      form_nxt.tc        = head_desc.tc;
    end
  end

  zt_corr_out u_out (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_form    (form_r),
    .i_take    (beat_take),
    .i_consume (beat_consume),
    .i_underrun(underrun),
    .o_beat    (beat_r)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      form_r      <= '0;
      beat_slot_r <= 1'b0;
    end else begin
      form_r <= form_nxt;
      if (beat_take) begin
        beat_slot_r <= form_r.slot;
      end
    end
  end

  assign o_tx_beat = beat_r;

  // ===========================================================================
  // Lane state
  // ===========================================================================

  logic                in_busy_nxt;
  logic                in_slot_nxt;
  logic [SLOTS-1:0]    slot_valid_nxt;
  logic                free_slot;
  logic                free;

  assign free      = (form_load && head_last && head.eof) || (discard && head.eof);
  assign free_slot = head.slot;

  always_comb begin
    in_busy_nxt    = in_busy_r;
    in_slot_nxt    = in_slot_r;
    slot_valid_nxt = slot_valid_r;
    if (i_grant.valid) begin
      in_busy_nxt = 1'b1;
    end else if (in_take && (in_word.skip || in_word.eof)) begin
      in_busy_nxt = 1'b0;
    end
    if (in_push && push_eof) begin
      in_slot_nxt = !in_slot_r;
    end
    if (free) begin
      slot_valid_nxt[free_slot] = 1'b0;
    end
    if (in_push && in_word.sof) begin
      slot_valid_nxt[in_slot_r] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_req_r    <= 1'b0;
      in_busy_r    <= 1'b0;
      in_src_r     <= 1'b0;
      in_tc_r      <= '0;
      in_max_sdu_r <= '0;
      in_drain_r   <= 1'b0;
      in_slot_r    <= 1'b0;
      in_widx_r    <= '0;
      slot_valid_r <= '0;
      la_wr_r      <= '0;
      la_rd_r      <= '0;
      la_count_r   <= '0;
      beat_pos_r   <= '0;
    end else begin
      sel_req_r    <= !in_busy_nxt && !slot_valid_nxt[in_slot_nxt];
      in_busy_r    <= in_busy_nxt;
      in_slot_r    <= in_slot_nxt;
      slot_valid_r <= slot_valid_nxt;
      if (i_grant.valid) begin
        in_src_r     <= i_grant.local_src;
        in_tc_r      <= i_grant.tc;
        in_max_sdu_r <= i_grant.max_sdu;
      end
      if (in_take && in_word.eof) begin
        in_drain_r <= 1'b0;
      end else if (in_push && in_over) begin
        in_drain_r <= 1'b1;
      end
      if (in_push) begin
        in_widx_r <= in_widx + 1'b1;
        la_wr_r   <= la_next(la_wr_r);
      end

      if (pop) begin
        la_rd_r    <= la_next(la_rd_r);
        beat_pos_r <= '0;
      end else if (form_load) begin
        beat_pos_r <= beat_pos_r + 1'b1;
      end
      la_count_r <= la_count_r + LA_PTR_W'(in_push) - LA_PTR_W'(pop);
    end
  end

  // Per-slot capture
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r      <= '0;
      old_corr_r  <= '0;
      corr_got_r  <= '0;
      comp_old_r  <= '0;
      comp_got_r  <= '0;
      fcs_pos_r   <= '0;
      len_known_r <= '0;
      bad_r       <= '0;
      abort_r     <= '0;
      wait_r      <= '0;
      trunc_r     <= '0;
    end else begin
      // Follow_Up answer
      if (lkp_late) begin
        wait_r[lkp_slot] <= 1'b0;
        if (i_lkp_rsp.hit) begin
          slot_r[lkp_slot].corr      <= slot_r[lkp_slot].edit_ok;
          slot_r[lkp_slot].cks_zero  <= slot_r[lkp_slot].edit_v4;
          slot_r[lkp_slot].comp_edit <= slot_r[lkp_slot].edit_v6;
          slot_r[lkp_slot].ts_value  <= i_lkp_rsp.corr;
        end else if (slot_r[lkp_slot].two_step) begin
          abort_r[lkp_slot] <= 1'b1;
        end
      end

      if (in_push) begin
        if (in_word.sof) begin
          slot_r[in_slot_r]      <= in_slot_desc;
          len_known_r[in_slot_r] <= 1'b0;
          bad_r[in_slot_r]       <= 1'b0;
          abort_r[in_slot_r]     <= in_ts_drop ||
                                    (sof_follow && ans_here && !ans_hit &&
                                     in_summary.two_step);
          wait_r[in_slot_r]      <= sof_follow && !ans_here;
          trunc_r[in_slot_r]     <= 1'b0;
        end
        for (int k = 0; k < 8; k++) begin
          if (corr_hit[k]) begin
            old_corr_r[in_slot_r][8*(7-k)+:8] <= corr_byte[k];
          end
        end
        for (int k = 0; k < 2; k++) begin
          if (comp_hit[k]) begin
            comp_old_r[in_slot_r][8*(1-k)+:8] <= comp_byte[k];
          end
        end
        corr_got_r[in_slot_r] <= (in_word.sof ? 8'd0 : corr_got_r[in_slot_r]) | corr_hit;
        comp_got_r[in_slot_r] <= (in_word.sof ? 2'd0 : comp_got_r[in_slot_r]) | comp_hit;
        if (push_eof) begin
          fcs_pos_r[in_slot_r]   <= word_base + POS_W'(push_nbytes) - POS_W'(4);
          len_known_r[in_slot_r] <= 1'b1;
          bad_r[in_slot_r]       <= (in_word.err != FERR_NONE) || in_over;
          trunc_r[in_slot_r]     <= in_over;
        end

        // Edits that would reach the FCS of a truncated frame are left out. No
        // byte of them can have been formed yet, because a byte waits until
        // four more bytes have arrived.
        if (in_over && (slot_r[in_slot_r].corr_pos + POS_W'(12) > POS_W'(in_max_sdu_r))) begin
          slot_r[in_slot_r].corr      <= 1'b0;
          slot_r[in_slot_r].cks_zero  <= 1'b0;
          slot_r[in_slot_r].comp_edit <= 1'b0;
        end
        if (in_over && (slot_r[in_slot_r].comp_pos + POS_W'(6) > POS_W'(in_max_sdu_r))) begin
          slot_r[in_slot_r].comp_edit <= 1'b0;
        end
      end
      if (underrun) begin
        abort_r[beat_slot_r] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Correction
  // ===========================================================================

  // Only stamp fields are read
  /* verilator lint_off UNUSEDSIGNAL */
  slot_desc_t         calc_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [31:0]        link_delay;
  logic               egress_valid;
  logic [1:0]         egress_sec;
  logic [NS_W-1:0]    egress_ns;
  logic [SUB_W-1:0]   egress_sub;
  logic               total_valid;

  assign calc_desc = slot_r[calc_slot_r];

  always_comb begin
    link_delay = '0;
    for (int p = 0; p < NUM_BPORTS; p++) begin
      if (calc_desc.add_link && calc_desc.in_port == PORT_W'(p)) begin
        link_delay = i_port_cfg[p].link_delay;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      calc_slot_r <= 1'b0;
    end else if (i_tx_commit.valid) begin
      calc_slot_r <= beat_slot_r;
    end
  end

  zt_corr_field #(
    .PORT (PORT)
  ) u_field (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_timebus        (i_timebus),
    .i_rr_step        (i_rr_step),
    .i_tx_phy_lat     (i_port_cfg[PORT].tx_phy_lat),
    .i_rr_eps         (i_rr_eps),
    .i_tx_commit      (i_tx_commit),
    .i_ts_insert      (slot_r[beat_slot_r].ts_insert),
    .i_key            (slot_r[beat_slot_r].key),
    .i_rc_sec         (calc_desc.rc_sec),
    .i_rc_ns          (calc_desc.rc_ns),
    .i_rc_sub         (calc_desc.rc_sub),
    .i_rr_acc         (calc_desc.rr_acc),
    .i_link_delay     (link_delay),
    .i_ts_add         (calc_desc.ts_add),
    .i_ts_value       (calc_desc.ts_value),
    .i_comp_odd       (calc_desc.comp_odd),
    .i_old_corr       (old_corr_r[calc_slot_r]),
    .i_old_corr_got   (&corr_got_r[calc_slot_r]),
    .i_comp_old       (comp_old_r[calc_slot_r]),
    .i_comp_old_got   (&comp_got_r[calc_slot_r]),
    .o_egress_valid   (egress_valid),
    .o_egress_sec     (egress_sec),
    .o_egress_ns      (egress_ns),
    .o_egress_sub     (egress_sub),
    .o_total_valid    (total_valid),
    .o_new_corr       (new_corr),
    .o_new_valid      (new_valid),
    .o_comp_new       (comp_new),
    .o_comp_new_valid (comp_new_valid),
    .o_ins            (o_ins),
    .i_ins_gnt        (i_ins_gnt)
  );

  // ===========================================================================
  // Two-step requests
  // ===========================================================================

  logic        ts_miss;

  assign ts_miss = (lkp_late && !i_lkp_rsp.hit &&
                    slot_r[lkp_slot].two_step) ||
                   (sof_follow && ans_here && !ans_hit && in_summary.two_step) ||
                   (in_push && in_word.sof && in_ts_drop);


  // ===========================================================================
  // Host stamps and events
  // ===========================================================================

  zt_corr_evt #(
    .PORT (PORT)
  ) u_evt (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_commit         (i_tx_commit.valid),
    .i_tx_stamp       (i_tx_stamp),
    .i_ts_req         (slot_r[beat_slot_r].ts_req),
    .i_tag            (slot_r[beat_slot_r].tag),
    .i_local_src      (slot_r[beat_slot_r].local_src),
    .i_frame_end      (beat_take && form_r.eof),
    .i_bad            (form_r.bad),
    .i_trunc          (form_r.trunc),
    .i_corr           (form_r.corr),
    .i_event_msg      (form_r.event_msg),
    .i_tc             (form_r.tc),
    .i_underrun       (underrun),
    .i_underrun_event (slot_r[beat_slot_r].event_msg),
    .i_underrun_tc    (slot_r[beat_slot_r].tc),
    .i_ts_miss        (ts_miss),
    .o_host_ts        (o_host_ts),
    .o_local_stamp    (o_local_stamp),
    .o_evt            (o_evt),
    .o_class_evt      (o_class_evt)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Look-ahead
  a_la_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_push |-> la_count_r < LA_PTR_W'(LA_DEPTH))
  else $error("look-ahead overflow");

  a_la_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> head_valid)
  else $error("pop of an empty look-ahead");

  // Handshakes
  a_grant_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant.valid |-> sel_req_r)
  else $error("grant without request");

  a_req_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant.valid |=> !sel_req_r)
  else $error("request held after grant");

  a_commit_sof :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tx_commit.valid |-> beat_r.valid && beat_r.sof)
  else $error("commit without a start of frame");

  a_sof_desc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_push && in_word.sof |-> !slot_valid_r[in_slot_r])
  else $error("frame started into a busy slot");

  // Beats wait for their lookup
  a_wait_unformed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    form_load |-> !wait_r[head.slot])
  else $error("beat formed while its lookup is waiting");

  a_trunc_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_push && push_eof && in_max_sdu_r != '0 |->
      word_base + POS_W'(push_nbytes) <= POS_W'(in_max_sdu_r))
  else $error("frame longer than its queueMaxSDU left the intake");

  // A truncated frame may end before its correctionField arrives, and it is
  // then sent unedited, so only frames still to be edited are checked
  a_calc_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !new_valid && total_valid && slot_r[calc_slot_r].corr |-> slot_valid_r[calc_slot_r])
  else $error("correction slot freed early");

  // The total is ready by the time the first correctionField beat could be
  // formed. The new field may still wait for late original bytes from a slow
  // source, which is an underrun and not a pipeline fault.
  logic corr_got_past_r;

  always_ff @(posedge i_clk) begin
    corr_got_past_r <= &corr_got_r[calc_slot_r];
  end

  a_corr_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_valid && !head_abort && (|in_corr) && calc_slot_r == head.slot &&
      (!form_r.valid || beat_take) |->
      total_valid && (new_valid || !corr_got_past_r))
  else $error("correctionField reached the form stage before its new value");

  // Egress stamp against the MAC, to one unit of 2^-16 ns. An addend change
  // between the commit and the SFD moves the counter by a few units that the
  // commit cannot foresee, so only frames that saw one addend are compared.
  logic               mac_stamp_v_r;
  stamp_t             mac_stamp_r;
  logic [47:0]        stamp_gap;
  addend_t            addend_last_r;
  logic               addend_moved_r;

  always_ff @(posedge i_clk) begin
    addend_last_r <= i_timebus.addend;
    if (!i_rst_n || i_tx_commit.valid) begin
      addend_moved_r <= 1'b0;
    end else if (i_timebus.addend != addend_last_r) begin
      addend_moved_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_tx_commit.valid) begin
      mac_stamp_v_r <= 1'b0;
    end else if (i_tx_stamp.valid) begin
      mac_stamp_v_r <= 1'b1;
      mac_stamp_r   <= i_tx_stamp.rc;
    end else if (mac_stamp_v_r && egress_valid) begin
      mac_stamp_v_r <= 1'b0;
    end
  end

  assign stamp_gap = {egress_sec, egress_ns, egress_sub} -
                     {mac_stamp_r.sec[1:0], mac_stamp_r.ns, mac_stamp_r.sub};

  a_stamp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mac_stamp_v_r && egress_valid && !addend_moved_r |->
      (stamp_gap == '0 || stamp_gap == 48'd1 || stamp_gap == '1))
  else
    $error(
      "egress stamp %0d.%0d differs from the MAC stamp %0d.%0d",
      egress_ns,
      egress_sub,
      mac_stamp_r.ns,
      mac_stamp_r.sub
    );
`endif

endmodule
