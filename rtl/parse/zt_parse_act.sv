// =============================================================================
// zt_parse_act.sv : transparent clock action per PTP message
// =============================================================================

module zt_parse_act
  import zt_pkg::*;
(
    input  logic           i_enable,
    input  logic     [3:0] i_msg_type,
    input  logic           i_two_step_flag,
    input  logic           i_no_room,
    input  tc_mode_t       i_mode,
    input  gen_act_e       i_announce,
    input  gen_act_e       i_signaling,
    input  gen_act_e       i_management,
    output logic           o_corr_en,
    output logic           o_add_link,
    output logic           o_ts_insert,
    output logic           o_ts_lookup,
    output logic           o_discard,
    output logic           o_discard_count,
    output logic           o_trap,
    output logic           o_copy
);

  logic     corr_want;
  logic     add_link;
  logic     ts_insert;
  logic     ts_lookup;
  logic     discard;
  logic     discard_count;
  logic     trap;
  logic     copy;
  logic     gen_sel;
  gen_act_e gen_act;

  // ===========================================================================
  // Message table
  // ===========================================================================

  always_comb begin
    corr_want     = 1'b0;
    add_link      = 1'b0;
    ts_insert     = 1'b0;
    ts_lookup     = 1'b0;
    discard       = 1'b0;
    discard_count = 1'b0;
    gen_sel       = 1'b0;
    gen_act       = GACT_FORWARD;

    unique case (i_msg_type)
      PTP_SYNC: begin
        add_link  = i_mode.p2p;
        ts_insert = i_mode.two_step && i_two_step_flag;
        corr_want = !ts_insert;
      end
      PTP_DELAY_REQ: begin
        if (i_mode.p2p) begin
          discard       = 1'b1;
          discard_count = 1'b1;
        end else begin
          ts_insert = i_mode.two_step;
          corr_want = !i_mode.two_step;
        end
      end
      PTP_PDELAY_REQ, PTP_PDELAY_RESP: begin
        discard   = i_mode.p2p;
        corr_want = !i_mode.p2p;
      end
      PTP_FOLLOW_UP: begin
        ts_lookup = 1'b1;
      end
      PTP_DELAY_RESP: begin
        if (i_mode.p2p) begin
          discard       = 1'b1;
          discard_count = 1'b1;
        end else begin
          ts_lookup = 1'b1;
        end
      end
      PTP_PDELAY_RESP_FU: begin
        discard = i_mode.p2p;
      end
      PTP_ANNOUNCE: begin
        gen_sel = 1'b1;
        gen_act = i_announce;
      end
      PTP_SIGNALING: begin
        gen_sel = 1'b1;
        gen_act = i_signaling;
      end
      PTP_MANAGEMENT: begin
        gen_sel = 1'b1;
        gen_act = i_management;
      end
      default: begin
      end
    endcase

    copy = gen_sel && gen_act == GACT_COPY;
    trap = gen_sel && gen_act == GACT_TRAP;
    if (gen_sel) begin
      discard       = gen_act == GACT_DROP;
      discard_count = gen_act == GACT_DROP;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  // An IPv6 message without room for the compensation bytes leaves uncorrected
  assign o_corr_en       = i_enable && corr_want && !i_no_room;
  assign o_add_link      = i_enable && add_link;
  assign o_ts_insert     = i_enable && ts_insert;
  assign o_ts_lookup     = i_enable && ts_lookup;
  assign o_discard       = i_enable && discard;
  assign o_discard_count = i_enable && discard_count;
  assign o_trap          = i_enable && trap;
  assign o_copy          = i_enable && copy;

endmodule
