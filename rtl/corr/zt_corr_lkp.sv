// =============================================================================
// zt_corr_lkp.sv : Follow_Up lookup of one lane and its answer
// =============================================================================

module zt_corr_lkp
  import zt_pkg::*;
#(
  parameter int PORT = 0
) (
  input  logic              i_clk,
  input  logic              i_rst_n,

  // First word of a Follow_Up copy offered, and taken into a slot
  input  logic              i_offer,
  input  logic              i_take,
  input  ts_key_t           i_key,
  input  logic              i_slot,

  output ts_lkp_req_t       o_lkp,
  input  ts_lkp_rsp_t       i_lkp_rsp,

  // Answer for the copy being taken, and the slot of a copy still waiting
  output logic              o_ans_here,
  output logic              o_ans_hit,
  output logic [CORR_W-1:0] o_ans_corr,
  output logic              o_late,
  output logic              o_slot
);

  // The lookup is sent when the first word is offered. An answer that comes
  // before the word is taken waits in ans_r, a later one goes to the slot,
  // where the copy waits for it.
  ts_lkp_req_t lkp_r;
  logic        slot_r;
  logic        taken_r;
  ts_lkp_rsp_t ans_r;
  logic        fire;

  assign fire = i_offer && !lkp_r.valid && !ans_r.valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lkp_r   <= '0;
      slot_r  <= 1'b0;
      taken_r <= 1'b0;
      ans_r   <= '0;
    end else begin
      if (fire) begin
        lkp_r.valid <= 1'b1;
        lkp_r.port  <= PORT_W'(PORT);
        lkp_r.key   <= i_key;
        slot_r      <= i_slot;
      end else if (i_lkp_rsp.valid) begin
        lkp_r.valid <= 1'b0;
      end

      if (i_take) begin
        ans_r.valid <= 1'b0;
        taken_r     <= !o_ans_here;
      end else if (i_lkp_rsp.valid) begin
        taken_r <= 1'b0;
        if (!taken_r) begin
          ans_r <= i_lkp_rsp;
        end
      end
    end
  end

  assign o_lkp      = lkp_r;
  assign o_ans_here = i_lkp_rsp.valid || ans_r.valid;
  assign o_ans_hit  = i_lkp_rsp.valid ? i_lkp_rsp.hit : ans_r.hit;
  assign o_ans_corr = i_lkp_rsp.valid ? i_lkp_rsp.corr : ans_r.corr;
  assign o_late     = i_lkp_rsp.valid && taken_r;
  assign o_slot     = slot_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_taken_with_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_take |-> fire || lkp_r.valid || ans_r.valid)
  else $error("Follow_Up taken without its lookup");

  a_taken_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> fire || slot_r == i_slot)
  else $error("Follow_Up answer meant for another slot");

  a_answer_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lkp_rsp.valid |-> lkp_r.valid)
  else $error("two-step answer without a lookup");

  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lkp_r.valid && !i_lkp_rsp.valid |=> lkp_r.valid && $stable(lkp_r))
  else $error("lookup changed before its answer");
`endif

endmodule
