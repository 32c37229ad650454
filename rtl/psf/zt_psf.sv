// =============================================================================
// zt_psf.sv : stream filters, gates and meters on the decision path
// =============================================================================

module zt_psf
  import zt_pkg::*;
  import zt_psf_pkg::*;
(
    input logic                       i_clk,
    input logic                       i_rst_n,
    input timebus_t                   i_timebus,
    /* verilator lint_off UNUSEDSIGNAL */
    // The port settings are not needed by the filters
    input port_cfg_t [NUM_BPORTS-1:0] i_port_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Lookups and ingress beats of the nine lanes
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the valid of a lookup request is used
    input lkp_req_t [NUM_BPORTS-1:0] i_lkp_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input lkp_rsp_t [NUM_BPORTS-1:0] i_lkp_rsp,
    input rx_beat_t [NUM_BPORTS-1:0] i_rx_beat,

    // Decisions
    input  dec_t i_dec,
    output logic o_dec_ready,
    output dec_t o_dec,
    input  logic i_dec_ready,

    output logic [NUM_BPORTS-1:0] o_sdu_err,

    // Registers
    input  reg_req_t i_reg_req,
    output reg_rsp_t o_reg_rsp,
    output logic     o_irq,

    output port_evt_t [NUM_BPORTS-1:0] o_evt
);

  localparam int LANES = NUM_BPORTS;

  // ===========================================================================
  // Interconnect
  // ===========================================================================

  logic                                       init_done;
  logic                                       flt_init_done;
  logic                                       meter_init_done;
  logic                                       sgate_init_done;
  logic                                       cnt_init_done;
  logic                                       cnt_full;

  logic                                       sg_enable;
  logic                                       sg_change;
  logic        [ NUM_SGATES-1:0]              sg_admin_states;
  logic        [   SGCL_IDX_W:0]              sg_admin_len;
  logic        [ INTERVAL_W-1:0]              sg_admin_cycle;
  logic        [      SEC_W-1:0]              sg_admin_base_sec;
  logic        [       NS_W-1:0]              sg_admin_base_ns;

  logic        [  NUM_SLOTS-1:0]              slot_used;
  logic        [  NUM_SLOTS-1:0]              slot_ok;
  logic        [  NUM_SLOTS-1:0][   SH_W-1:0] slot_sh;
  logic        [  NUM_SLOTS-1:0]              slot_pin;
  logic        [      LANES-1:0]              lkp_load;
  logic        [      LANES-1:0]              lkp_cancel;
  logic        [  NUM_SLOTS-1:0]              slot_drop;
  filter_t     [  NUM_SLOTS-1:0]              slot_flt;
  logic                                       loading;
  logic        [  NUM_SLOTS-1:0]              target;
  logic        [  NUM_SLOTS-1:0]              target_en;
  logic        [  NUM_SLOTS-1:0][METER_W-1:0] target_meter;
  logic        [  NUM_SLOTS-1:0]              refresh;
  logic                                       stage;
  logic        [    METER_W-1:0]              stage_meter;
  logic                                       stage_ready;
  logic                                       commit;
  logic        [  NUM_SLOTS-1:0]              commit_slots;
  logic                                       commit_en;
  meter_view_t [  NUM_SLOTS-1:0]              view;
  charge_t     [      LANES-1:0]              charge;

  /* verilator lint_off UNUSEDSIGNAL */
  // One command record serves every table, so some fields are not used here
  tbl_cmd_t                                   flt_cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  tbl_done_t                                  flt_done;
  tbl_cmd_t                                   meter_cmd;
  tbl_done_t                                  meter_done;
  tbl_cmd_t                                   sgate_cmd;
  logic                                       sgate_cmd_oper;
  tbl_done_t                                  sgate_done;
  tbl_cmd_t                                   cnt_cmd;
  tbl_done_t                                  cnt_done;
  cnt_evt_t                                   dec_cnt;
  cnt_evt_t    [      LANES-1:0]              end_cnt;

  logic        [ NUM_SGATES-1:0]              gates;
  logic                                       sg_pending;
  logic                                       sg_change_pending;
  logic                                       sg_running;
  logic                                       sg_swap;
  logic        [   SGCL_IDX_W:0]              sg_oper_len;
  logic        [ INTERVAL_W-1:0]              sg_oper_cycle;

  // Register state used by the datapath
  logic        [NUM_STREAMS-1:0]              blocked_r;
  logic        [ NUM_METERS-1:0]              mark_red_r;
  logic        [NUM_STREAMS-1:0]              blocked_set;
  logic        [ NUM_METERS-1:0]              mark_red_set;
  logic        [ NUM_SGATES-1:0][        3:0] ipv_r;

  assign init_done = flt_init_done && meter_init_done && sgate_init_done && cnt_init_done;

  // Lane length tracking, ended frames oldest first
  logic        [ LANES-1:0]                             in_frame_r;
  logic        [ LANES-1:0][      LEN_W-1:0]            len_r;
  logic        [ LANES-1:0][      LEN_W-1:0]            len_add;
  logic        [ LANES-1:0][ENDED_SLOTS-1:0]            ended_vld_r;
  logic        [ LANES-1:0][ENDED_SLOTS-1:0][LEN_W-1:0] ended_len_r;
  logic        [ LANES-1:0]                             ended;

  // ===========================================================================
  // Decision lane
  // ===========================================================================

  logic        [LANE_W-1:0]                             dec_lane;
  logic                                                 dec_lane_ok;
  logic                                                 dec_need;
  logic                                                 dec_hit;
  logic                                                 dec_stall;
  logic                                                 dec_offer;
  logic                                                 dec_decide;
  logic                                                 offered_r;

  logic                                                 dec_slot_ok;
  filter_t                                              dec_slot_flt;
  meter_view_t                                          dec_view;
  logic                                                 dec_ended;
  logic        [ LEN_W-1:0]                             dec_ended_len;
  logic        [ LEN_W-1:0]                             dec_rx_len;

  assign dec_lane = LANE_W'(i_dec.in_port);
  assign dec_lane_ok = (i_dec.in_port < PORT_W'(LANES));
  assign dec_need = i_dec.valid && i_dec.sh_valid && (i_dec.drop == DROP_NONE) && dec_lane_ok;
  assign dec_hit = dec_slot_ok && (!dec_slot_flt.ctl.meter_en || dec_view.loaded);

  // Lane state of the decision, selected by compare so that a port number
  // past the lanes reads nothing. The slot is the one of the lane that holds
  // the decision's stream handle, and there is at most one.
  always_comb begin
    dec_slot_ok   = 1'b0;
    dec_slot_flt  = '0;
    dec_view      = '0;
    dec_ended     = 1'b0;
    dec_ended_len = '0;
    dec_rx_len    = '0;
    for (int l = 0; l < LANES; l++) begin
      if (dec_lane == LANE_W'(l)) begin
        dec_ended     = ended[l];
        dec_ended_len = ended_len_r[l][0];
        dec_rx_len    = len_r[l];
        for (int k = 0; k < LANE_SLOTS; k++) begin
          if (slot_ok[l*LANE_SLOTS+k] && (slot_sh[l*LANE_SLOTS+k] == i_dec.sh)) begin
            dec_slot_ok  = 1'b1;
            dec_slot_flt = slot_flt[l*LANE_SLOTS+k];
            dec_view     = view[l*LANE_SLOTS+k];
          end
        end
      end
    end
  end
  assign dec_stall   = (dec_need && (!dec_hit || !init_done)) || (i_dec.valid && cnt_full);

  // A decision is decided in the cycle of its first offer, and from then on
  // it is offered with the same outcome until admission takes it. The arbiter
  // holds it meanwhile, and nothing else of the lane changes for it.
  assign dec_offer   = i_dec.valid && (offered_r || !dec_stall);
  assign dec_decide  = i_dec.valid && !offered_r && !dec_stall;
  assign o_dec_ready = dec_offer && i_dec_ready;

  // ===========================================================================
  // Decision
  // ===========================================================================

  filter_t             flt;
  logic                match;
  logic                is_blocked;
  logic                oversize;
  logic    [LEN_W-1:0] dec_len;
  logic                gate_open;
  logic                red;
  logic                yellow;
  logic                meter_drop;
  drop_e               psf_drop;

  assign flt = dec_slot_flt;
  assign match = dec_need && flt.ctl.enable && (flt.ctl.prio_any || (flt.ctl.prio == i_dec.tc));
  assign is_blocked = blocked_r[i_dec.sh];
  assign dec_len = dec_ended ? dec_ended_len : dec_rx_len;
  assign oversize = (flt.max_sdu != '0) && (dec_len > flt.max_sdu);
  assign gate_open = gates[flt.ctl.gate];
  assign red = mark_red_r[flt.ctl.meter] || (!dec_view.green && !dec_view.yellow);
  assign yellow = !dec_view.green && dec_view.yellow;
  assign meter_drop = flt.ctl.meter_en && (red || (yellow && dec_view.drop_yellow));

  always_comb begin
    psf_drop = DROP_NONE;
    if (match) begin
      if (is_blocked || oversize) begin
        psf_drop = DROP_SDU;
      end else if (!gate_open) begin
        psf_drop = DROP_SGATE;
      end else if (meter_drop) begin
        psf_drop = DROP_METER;
      end
    end
  end

  // Outcome at the first offer, kept until the take
  drop_e            out_drop;
  logic  [TC_W-1:0] out_tc;
  drop_e            held_drop_r;
  logic  [TC_W-1:0] held_tc_r;

  always_comb begin
    out_drop = i_dec.drop;
    out_tc   = i_dec.tc;
    if (match) begin
      out_drop = psf_drop;
      if ((psf_drop == DROP_NONE) && ipv_r[flt.ctl.gate][3]) begin
        out_tc = ipv_r[flt.ctl.gate][TC_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offered_r   <= 1'b0;
      held_drop_r <= DROP_NONE;
      held_tc_r   <= '0;
    end else begin
      offered_r <= dec_offer && !i_dec_ready;
      if (dec_decide) begin
        held_drop_r <= out_drop;
        held_tc_r   <= out_tc;
      end
    end
  end

  always_comb begin
    o_dec       = i_dec;
    o_dec.valid = dec_offer;
    o_dec.drop  = offered_r ? held_drop_r : out_drop;
    o_dec.tc    = offered_r ? held_tc_r : out_tc;
  end

  // ===========================================================================
  // Lane frames: length, end check and charge
  // ===========================================================================

  logic      [LANES-1:0]              decided_r;
  logic      [LANES-1:0]              arm_r;
  logic      [LANES-1:0][  LEN_W-1:0] arm_max_r;
  logic      [LANES-1:0][   SH_W-1:0] arm_sh_r;
  logic      [LANES-1:0]              arm_block_r;
  logic      [LANES-1:0]              arm_meter_r;
  logic      [LANES-1:0][METER_W-1:0] arm_meter_idx_r;
  logic      [LANES-1:0]              arm_yellow_r;
  logic      [LANES-1:0]              sdu_err;
  port_evt_t [LANES-1:0]              evt_r;

  always_comb begin
    blocked_set  = '0;
    mark_red_set = '0;
    sdu_err      = '0;
    charge       = '0;
    end_cnt      = '0;

    // Decision outcome
    dec_cnt      = '0;
    if (dec_decide && match) begin
      dec_cnt.valid       = 1'b1;
      dec_cnt.sh          = i_dec.sh;
      dec_cnt.matching    = 1'b1;
      dec_cnt.passing     = !is_blocked && !oversize && gate_open;
      dec_cnt.not_passing = !is_blocked && !oversize && !gate_open;
      dec_cnt.red         = !is_blocked && !oversize && gate_open && flt.ctl.meter_en && red;
      if (oversize && flt.ctl.block_oversize) begin
        blocked_set[i_dec.sh] = 1'b1;
      end
      if (!is_blocked && !oversize && gate_open && flt.ctl.meter_en && red &&
          dec_view.mark_red_en) begin
        mark_red_set[flt.ctl.meter] = 1'b1;
      end
    end

    for (int l = 0; l < LANES; l++) begin
      logic             take_here;
      logic             pass_here;
      logic [LEN_W-1:0] end_len;
      logic [LEN_W-1:0] end_max;
      logic [ SH_W-1:0] end_sh;
      logic             end_block;
      logic             end_over;

      take_here = dec_decide && match && (dec_lane == LANE_W'(l));
      end_max   = '0;
      end_sh    = '0;
      end_block = 1'b0;
      end_over  = 1'b0;
      pass_here = take_here && (psf_drop == DROP_NONE);
      end_len   = len_r[l] + (i_rx_beat[l].hi_valid ? LEN_W'(2) : LEN_W'(1));

      if (take_here && (psf_drop == DROP_SDU)) begin
        end_cnt[l].valid           = 1'b1;
        end_cnt[l].sh              = i_dec.sh;
        end_cnt[l].not_passing_sdu = 1'b1;
      end

      // Dropped at the gate or the meter after a maximum SDU check
      if (take_here && (psf_drop != DROP_NONE) && (psf_drop != DROP_SDU) &&
          (flt.max_sdu != '0)) begin
        end_cnt[l].valid       = 1'b1;
        end_cnt[l].sh          = i_dec.sh;
        end_cnt[l].passing_sdu = 1'b1;
      end

      // Decision of a frame that has already ended
      if (pass_here && ended[l]) begin
        end_cnt[l].valid       = flt.max_sdu != '0;
        end_cnt[l].sh          = i_dec.sh;
        end_cnt[l].passing_sdu = flt.max_sdu != '0;
        if (flt.ctl.meter_en) begin
          charge[l].valid  = 1'b1;
          charge[l].meter  = flt.ctl.meter;
          charge[l].yellow = !dec_view.green;
          charge[l].len    = ended_len_r[l][0];
        end
      end

      // End of a frame decided before it
      if (i_rx_beat[l].valid && i_rx_beat[l].eof && in_frame_r[l] && !i_rx_beat[l].sof &&
          (arm_r[l] || (pass_here && !ended[l]))) begin
        end_max                    = arm_r[l] ? arm_max_r[l] : flt.max_sdu;
        end_sh                     = arm_r[l] ? arm_sh_r[l] : i_dec.sh;
        end_block                  = arm_r[l] ? arm_block_r[l] : flt.ctl.block_oversize;
        end_over                   = (end_max != '0) && (end_len > end_max);
        end_cnt[l].valid           = end_max != '0;
        end_cnt[l].sh              = end_sh;
        end_cnt[l].passing_sdu     = (end_max != '0) && !end_over;
        end_cnt[l].not_passing_sdu = end_over;
        sdu_err[l]                 = end_over;
        if (end_over && end_block) begin
          blocked_set[end_sh] = 1'b1;
        end
        if (arm_r[l] ? arm_meter_r[l] : flt.ctl.meter_en) begin
          charge[l].valid  = 1'b1;
          charge[l].meter  = arm_r[l] ? arm_meter_idx_r[l] : flt.ctl.meter;
          charge[l].yellow = arm_r[l] ? arm_yellow_r[l] : !dec_view.green;
          charge[l].len    = end_len;
        end
      end
    end
  end

  assign o_sdu_err = sdu_err;

  // ===========================================================================
  // Ended frames waiting for their decisions
  // ===========================================================================

  logic [LANES-1:0]                             ended_push;
  logic [LANES-1:0]                             ended_pop;
  logic [LANES-1:0][ENDED_SLOTS-1:0]            ended_vld_nxt;
  logic [LANES-1:0][ENDED_SLOTS-1:0][LEN_W-1:0] ended_len_nxt;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      logic             take_lane;
      logic [LEN_W-1:0] bytes;
      logic [  LEN_W:0] sum;
      logic             placed;

      take_lane = dec_decide && (dec_lane == LANE_W'(l));
      bytes = i_rx_beat[l].hi_valid ? LEN_W'(2) : LEN_W'(1);
      sum = (LEN_W + 1)'(len_r[l]) + (LEN_W + 1)'(bytes);
      len_add[l] = sum[LEN_W] ? '1 : sum[LEN_W-1:0];
      ended[l] = ended_vld_r[l][0];

      // The decisions of a lane come in frame order, so a decision belongs
      // to the oldest ended frame when there is one. A frame short of
      // MIN_FRAME has no decision and is not kept.
      ended_pop[l] = take_lane && ended[l];
      ended_push[l] = i_rx_beat[l].valid && i_rx_beat[l].eof && !i_rx_beat[l].sof &&
                      in_frame_r[l] && !decided_r[l] && !(take_lane && !ended[l]) &&
                      len_add[l] >= LEN_W'(MIN_FRAME);

      // Shift out the decided frame, then append the new one
      ended_vld_nxt[l] = ended_vld_r[l];
      ended_len_nxt[l] = ended_len_r[l];
      if (ended_pop[l]) begin
        ended_vld_nxt[l] = ended_vld_r[l] >> 1;
        for (int k = 0; k < ENDED_SLOTS - 1; k++) begin
          ended_len_nxt[l][k] = ended_len_r[l][k+1];
        end
      end
      placed = 1'b0;
      for (int k = 0; k < ENDED_SLOTS; k++) begin
        if (ended_push[l] && !placed && !ended_vld_nxt[l][k]) begin
          ended_vld_nxt[l][k] = 1'b1;
          ended_len_nxt[l][k] = i_rx_beat[l].sof ? bytes : len_add[l];
          placed              = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ended_vld_r <= '0;
      ended_len_r <= '0;
    end else begin
      ended_vld_r <= ended_vld_nxt;
      ended_len_r <= ended_len_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_frame_r      <= '0;
      len_r           <= '0;
      decided_r       <= '0;
      arm_r           <= '0;
      arm_max_r       <= '0;
      arm_sh_r        <= '0;
      arm_block_r     <= '0;
      arm_meter_r     <= '0;
      arm_meter_idx_r <= '0;
      arm_yellow_r    <= '0;
      evt_r           <= '0;
    end else begin
      evt_r <= '0;
      for (int l = 0; l < LANES; l++) begin
        logic             take_lane;
        logic             pass_lane;
        logic [LEN_W-1:0] bytes;

        take_lane = dec_decide && (dec_lane == LANE_W'(l));
        pass_lane = take_lane && match && (psf_drop == DROP_NONE);
        bytes     = i_rx_beat[l].hi_valid ? LEN_W'(2) : LEN_W'(1);

        // Decision of the frame being received, when no ended frame waits
        if (take_lane) begin
          if (!ended[l]) begin
            decided_r[l]       <= 1'b1;
            arm_r[l]           <= pass_lane && in_frame_r[l];
            arm_max_r[l]       <= flt.max_sdu;
            arm_sh_r[l]        <= i_dec.sh;
            arm_block_r[l]     <= flt.ctl.block_oversize;
            arm_meter_r[l]     <= flt.ctl.meter_en;
            arm_meter_idx_r[l] <= flt.ctl.meter;
            arm_yellow_r[l]    <= !dec_view.green;
          end
          evt_r[l].drop_sgate <= match && (psf_drop == DROP_SGATE);
          evt_r[l].drop_meter <= match && (psf_drop == DROP_METER);
          evt_r[l].drop_sdu   <= match && (psf_drop == DROP_SDU);
        end

        // Beats
        if (i_rx_beat[l].valid) begin
          if (i_rx_beat[l].sof) begin
            in_frame_r[l] <= !i_rx_beat[l].eof;
            len_r[l]      <= bytes;
            arm_r[l]      <= 1'b0;
            decided_r[l]  <= 1'b0;
          end else if (in_frame_r[l]) begin
            len_r[l] <= len_add[l];
            if (i_rx_beat[l].eof) begin
              in_frame_r[l] <= 1'b0;
              arm_r[l]      <= 1'b0;
              if (sdu_err[l]) begin
                evt_r[l].drop_sdu <= 1'b1;
              end
            end
          end
        end
      end
    end
  end

  assign o_evt = evt_r;

  // ===========================================================================
  // Units
  // ===========================================================================

  for (genvar l = 0; l < LANES; l++) begin : g_pin
    zt_psf_pin u_pin (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_rx_beat  (i_rx_beat[l]),
        .i_lkp_req  (i_lkp_req[l]),
        .i_lkp_rsp  (i_lkp_rsp[l]),
        .i_dec_take (dec_decide && i_dec.sh_valid && dec_lane_ok && (dec_lane == LANE_W'(l))),
        .i_dec_sh   (i_dec.sh),
        .o_load     (lkp_load[l]),
        .o_cancel   (lkp_cancel[l]),
        .i_slot_used(slot_used[l*LANE_SLOTS+:LANE_SLOTS]),
        .i_slot_sh  (slot_sh[l*LANE_SLOTS+:LANE_SLOTS]),
        .o_pin      (slot_pin[l*LANE_SLOTS+:LANE_SLOTS])
    );
  end

  zt_psf_filter u_filter (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_lkp_rsp     (i_lkp_rsp),
      .i_lkp_load    (lkp_load),
      .i_cancel      (lkp_cancel),
      .i_dec_need    (dec_need && !offered_r),
      .i_dec_lane    (dec_lane),
      .i_dec_sh      (i_dec.sh),
      .i_slot_pin    (slot_pin),
      .o_slot_used   (slot_used),
      .o_slot_ok     (slot_ok),
      .o_slot_sh     (slot_sh),
      .o_slot_flt    (slot_flt),
      .o_loading     (loading),
      .o_target      (target),
      .o_target_en   (target_en),
      .o_target_meter(target_meter),
      .o_refresh     (refresh),
      .o_drop        (slot_drop),
      .o_stage       (stage),
      .o_stage_meter (stage_meter),
      .i_stage_ready (stage_ready),
      .o_commit      (commit),
      .o_commit_slots(commit_slots),
      .o_commit_en   (commit_en),
      .i_cmd         (flt_cmd),
      .o_done        (flt_done),
      .o_init_done   (flt_init_done)
  );

  zt_psf_meter u_meter (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_target      (target),
      .i_target_en   (target_en),
      .i_target_meter(target_meter),
      .i_refresh     (refresh),
      .i_drop        (slot_drop),
      .i_loading     (loading),
      .o_view        (view),
      .i_stage       (stage),
      .i_stage_meter (stage_meter),
      .o_stage_ready (stage_ready),
      .i_commit      (commit),
      .i_commit_slots(commit_slots),
      .i_commit_en   (commit_en),
      .i_charge      (charge),
      .i_cmd         (meter_cmd),
      .o_done        (meter_done),
      .o_init_done   (meter_init_done)
  );

  zt_psf_sgate u_sgate (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_timebus       (i_timebus),
      .i_enable        (sg_enable),
      .i_change        (sg_change),
      .i_admin_states  (sg_admin_states),
      .i_admin_len     (sg_admin_len),
      .i_admin_cycle   (sg_admin_cycle),
      .i_admin_base_sec(sg_admin_base_sec),
      .i_admin_base_ns (sg_admin_base_ns),
      .i_cmd           (sgate_cmd),
      .i_cmd_oper      (sgate_cmd_oper),
      .o_done          (sgate_done),
      .o_gates         (gates),
      .o_pending       (sg_pending),
      .o_change_pending(sg_change_pending),
      .o_running       (sg_running),
      .o_swap          (sg_swap),
      .o_oper_len      (sg_oper_len),
      .o_oper_cycle    (sg_oper_cycle),
      .o_init_done     (sgate_init_done)
  );

  zt_psf_cnt u_cnt (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_dec_evt  (dec_cnt),
      .o_dec_full (cnt_full),
      .i_end_evt  (end_cnt),
      .i_cmd      (cnt_cmd),
      .o_done     (cnt_done),
      .o_init_done(cnt_init_done)
  );

  zt_psf_reg u_reg (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_init_done        (init_done),
      .i_reg_req          (i_reg_req),
      .o_reg_rsp          (o_reg_rsp),
      .o_irq              (o_irq),
      .i_blocked_set      (blocked_set),
      .o_blocked          (blocked_r),
      .i_mark_red_set     (mark_red_set),
      .o_mark_red         (mark_red_r),
      .o_ipv              (ipv_r),
      .o_sg_enable        (sg_enable),
      .o_sg_change        (sg_change),
      .o_sg_admin_states  (sg_admin_states),
      .o_sg_admin_len     (sg_admin_len),
      .o_sg_admin_cycle   (sg_admin_cycle),
      .o_sg_admin_base_sec(sg_admin_base_sec),
      .o_sg_admin_base_ns (sg_admin_base_ns),
      .i_sg_gates         (gates),
      .i_sg_pending       (sg_pending),
      .i_sg_change_pending(sg_change_pending),
      .i_sg_running       (sg_running),
      .i_sg_swap          (sg_swap),
      .i_sg_oper_len      (sg_oper_len),
      .i_sg_oper_cycle    (sg_oper_cycle),
      .o_flt_cmd          (flt_cmd),
      .i_flt_done         (flt_done),
      .o_meter_cmd        (meter_cmd),
      .i_meter_done       (meter_done),
      .o_sgate_cmd        (sgate_cmd),
      .o_sgate_oper       (sgate_cmd_oper),
      .i_sgate_done       (sgate_done),
      .o_cnt_cmd          (cnt_cmd),
      .i_cnt_done         (cnt_done)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_dec_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dec.valid && !o_dec_ready |=> i_dec.valid);

  a_dec_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_dec.sh_valid && o_dec.valid |-> (o_dec == i_dec));

  // An offer is never withdrawn or changed before admission takes it
  a_offer_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dec.valid && !i_dec_ready |=> o_dec.valid && $stable(
      o_dec
  ));

  a_offer_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dec_ready == (o_dec.valid && i_dec_ready));

  a_offer_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dec_decide |-> o_dec.valid && !offered_r);

  for (genvar l = 0; l < LANES; l++) begin : g_check
    a_ended_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ended_push[l] && !ended_pop[l] |-> !ended_vld_r[l][ENDED_SLOTS-1]);

    a_ended_packed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (ended_vld_r[l] & (ended_vld_r[l] + ENDED_SLOTS'(1))) == '0);

    a_armed_alone :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) arm_r[l] |-> !ended[l]);

    a_sdu_at_end :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sdu_err[l] |-> i_rx_beat[l].valid && i_rx_beat[l].eof);

    // Decision taken while every slot of its lane holds a loaded stream
    c_full_lane :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_decide && dec_need && (dec_lane == LANE_W'(l)) &&
      (slot_ok[l*LANE_SLOTS+:LANE_SLOTS] == '1));
  end

  // A slot is ready at most LOAD_CYCLES after the lookup answer that loads
  // it, so a decision that waits for its slot waits no longer
  localparam int WAIT_W = 6;

  for (genvar c = 0; c < NUM_SLOTS; c++) begin : g_slot
    logic              ready;
    logic [WAIT_W-1:0] wait_r;

    assign ready = slot_ok[c] && (!slot_flt[c].ctl.meter_en || view[c].loaded);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !init_done || !slot_used[c] || ready) begin
        wait_r <= '0;
      end else if (wait_r != '1) begin
        wait_r <= wait_r + 1'b1;
      end
    end

    a_load_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wait_r) < LOAD_CYCLES);
  end

  a_stall_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dec_stall && init_done |-> ##[0:LOAD_CYCLES] !dec_stall);

  // While admission has taken decisions at most one every three cycles since
  // reset, the counter queue never holds one. A decision can be decided one
  // cycle after the take of the one before, but no earlier.
  logic       take;
  logic [1:0] take_since_r;
  logic       rate_kept_r;

  assign take = o_dec.valid && i_dec_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_since_r <= 2'd3;
      rate_kept_r  <= 1'b1;
    end else begin
      take_since_r <= take ? 2'd1 : ((take_since_r == 2'd3) ? 2'd3 : take_since_r + 2'd1);
      if (take && (take_since_r != 2'd3)) begin
        rate_kept_r <= 1'b0;
      end
    end
  end

  a_cnt_no_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rate_kept_r && i_dec.valid |-> !cnt_full);

  a_cnt_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rate_kept_r |-> (u_cnt.count_r <= 3));
`endif

endmodule
