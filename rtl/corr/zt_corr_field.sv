// =============================================================================
// zt_corr_field.sv : new correctionField, compensation and two-step insert
// =============================================================================

module zt_corr_field
  import zt_pkg::*;
  import zt_corr_pkg::*;
#(
  parameter int PORT = 0
) (
  input  logic                        i_clk,
  input  logic                        i_rst_n,

  input  timebus_t                    i_timebus,
  input  logic signed [RR_STEP_W-1:0] i_rr_step,
  input  logic [15:0]                 i_tx_phy_lat,
  input  logic [EPS_W-1:0]            i_rr_eps,
  input  tx_commit_t                  i_tx_commit,

  // Frame being committed
  input  logic                        i_ts_insert,
  input  ts_key_t                     i_key,

  // Frame last committed, stable from the third cycle after its commit
  input  logic [1:0]                  i_rc_sec,
  input  logic [NS_W-1:0]             i_rc_ns,
  input  logic [SUB_W-1:0]            i_rc_sub,
  input  logic [RR_ACC_W-1:0]         i_rr_acc,
  input  logic [31:0]                 i_link_delay,
  input  logic                        i_ts_add,
  input  logic [CORR_W-1:0]           i_ts_value,
  input  logic                        i_comp_odd,
  input  logic [CORR_W-1:0]           i_old_corr,
  input  logic                        i_old_corr_got,
  input  logic [15:0]                 i_comp_old,
  input  logic                        i_comp_old_got,

  // Egress stamp and edits
  output logic                        o_egress_valid,
  output logic [1:0]                  o_egress_sec,
  output logic [NS_W-1:0]             o_egress_ns,
  output logic [SUB_W-1:0]            o_egress_sub,
  output logic                        o_total_valid,
  output logic [CORR_W-1:0]           o_new_corr,
  output logic                        o_new_valid,
  output logic [15:0]                 o_comp_new,
  output logic                        o_comp_new_valid,

  // Two-step insert
  output ts_ins_t                     o_ins,
  input  logic                        i_ins_gnt
);

  function automatic logic [15:0] ones_add(input logic [15:0] a, input logic [15:0] b);
    logic [16:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[15:0] + {15'd0, sum[16]};
  endfunction

  function automatic logic [17:0] word_sum(input logic [63:0] x);
    return {2'd0, x[63:48]} + {2'd0, x[47:32]} + {2'd0, x[31:16]} + {2'd0, x[15:0]};
  endfunction

  function automatic logic [15:0] fold(input logic [17:0] x);
    logic [16:0] sum;
    sum = {1'b0, x[15:0]} + {15'd0, x[17:16]};
    return sum[15:0] + {15'd0, sum[16]};
  endfunction

  // ===========================================================================
  // Residence
  // ===========================================================================

  logic               total_valid;
  logic [CORR_W-1:0]  total;

  zt_corr_calc u_calc (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_start        (i_tx_commit.valid),
    .i_cycles       (i_tx_commit.cycles),
    .i_sfd_hi       (i_tx_commit.sfd_hi),
    .i_timebus      (i_timebus),
    .i_rr_step      (i_rr_step),
    .i_tx_phy_lat   (i_tx_phy_lat),
    .i_rr_eps       (i_rr_eps),
    .i_rc_sec       (i_rc_sec),
    .i_rc_ns        (i_rc_ns),
    .i_rc_sub       (i_rc_sub),
    .i_rr_acc       (i_rr_acc),
    .i_link_delay   (i_link_delay),
    .o_egress_valid (o_egress_valid),
    .o_egress_sec   (o_egress_sec),
    .o_egress_ns    (o_egress_ns),
    .o_egress_sub   (o_egress_sub),
    .o_total_valid  (total_valid),
    .o_total        (total)
  );

  assign o_total_valid = total_valid;

  // ===========================================================================
  // New correctionField, then the IPv6 compensation in one's complement
  // ===========================================================================

  logic [CORR_W-1:0] new_corr_r;
  logic              new_valid_r;
  logic [15:0]       comp_new_r;
  logic              comp_new_valid_r;
  logic [3:0]        ones_v_r;
  logic [17:0]       old_sum_r;
  logic [17:0]       new_sum_r;
  logic [15:0]       old_fold_r;
  logic [15:0]       new_fold_r;
  logic [15:0]       comp_delta_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      new_corr_r       <= '0;
      new_valid_r      <= 1'b0;
      ones_v_r         <= '0;
      old_sum_r        <= '0;
      new_sum_r        <= '0;
      old_fold_r       <= '0;
      new_fold_r       <= '0;
      comp_delta_r     <= '0;
      comp_new_r       <= '0;
      comp_new_valid_r <= 1'b0;
    end else if (i_tx_commit.valid) begin
      new_valid_r      <= 1'b0;
      ones_v_r         <= '0;
      comp_new_valid_r <= 1'b0;
    end else begin
      if (total_valid && i_old_corr_got && !new_valid_r) begin
        new_corr_r  <= i_old_corr + (i_ts_add ? i_ts_value : total);
        new_valid_r <= 1'b1;
        ones_v_r[0] <= 1'b1;
      end
      if (ones_v_r[0]) begin
        old_sum_r   <= word_sum(i_old_corr);
        new_sum_r   <= word_sum(new_corr_r);
        ones_v_r[0] <= 1'b0;
        ones_v_r[1] <= 1'b1;
      end
      if (ones_v_r[1]) begin
        old_fold_r  <= fold(old_sum_r);
        new_fold_r  <= fold(new_sum_r);
        ones_v_r[1] <= 1'b0;
        ones_v_r[2] <= 1'b1;
      end
      if (ones_v_r[2]) begin
        comp_delta_r <= ones_add(old_fold_r, ~new_fold_r);
        ones_v_r[2]  <= 1'b0;
        ones_v_r[3]  <= 1'b1;
      end
      if (ones_v_r[3] && i_comp_old_got && !comp_new_valid_r) begin
        comp_new_valid_r <= 1'b1;
        comp_new_r       <= ones_add(i_comp_old,
                                     i_comp_odd ? {comp_delta_r[7:0], comp_delta_r[15:8]} :
                                                  comp_delta_r);
      end
    end
  end

  assign o_new_corr       = new_corr_r;
  assign o_new_valid      = new_valid_r;
  assign o_comp_new       = comp_new_r;
  assign o_comp_new_valid = comp_new_valid_r;

  // ===========================================================================
  // Two-step insert
  // ===========================================================================

  // Insert once per commit, as soon as the correction is known. The key is
  // taken at the commit, so a slot reused after an underrun cannot lend its
  // key to the value of the frame before.
  ts_ins_t ins_r;
  logic    ins_want_r;
  ts_key_t ins_key_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ins_r      <= '0;
      ins_want_r <= 1'b0;
      ins_key_r  <= '0;
    end else begin
      if (i_ins_gnt) begin
        ins_r.valid <= 1'b0;
      end
      if (i_tx_commit.valid) begin
        ins_want_r <= i_ts_insert;
        ins_key_r  <= i_key;
      end else if (ins_want_r && total_valid) begin
        ins_want_r  <= 1'b0;
        ins_r.valid <= 1'b1;
        ins_r.port  <= PORT_W'(PORT);
        ins_r.key   <= ins_key_r;
        ins_r.value <= total;
      end
    end
  end

  assign o_ins = ins_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_ins_before_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tx_commit.valid |-> !ins_r.valid && !ins_want_r)
  else $error("insert still waiting at the next commit");

  a_ins_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ins_r.valid && !i_ins_gnt |=> ins_r.valid && $stable(ins_r))
  else $error("insert changed before its grant");

  a_ins_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tx_commit.valid && i_ts_insert |-> ##8 ins_r.valid)
  else $error("insert not presented 8 cycles after its commit");

  a_ins_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $rose(ins_r.valid) |-> $past(i_tx_commit.valid && i_ts_insert, 8))
  else $error("insert presented without a commit 8 cycles before");
`endif

endmodule
