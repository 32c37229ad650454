// =============================================================================
// zt_corr_form.sv : edited bytes and FCS marks of one transmit beat
// =============================================================================

module zt_corr_form
  import zt_pkg::*;
  import zt_corr_pkg::*;
(
  // Only the data, end and position fields are read
  /* verilator lint_off UNUSEDSIGNAL */
  input  la_entry_t              i_head,
  input  slot_desc_t             i_head_desc,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic       [      2:0] i_beat_pos,
  input  logic       [POS_W-1:0] i_fcs_pos,
  input  logic                   i_len_known,
  input  logic       [     63:0] i_new_corr,
  input  logic       [     15:0] i_comp_new,

  output logic                   o_head_last,
  output logic                   o_hi_valid,
  output logic       [POS_W-1:0] o_byte_pos,
  output logic       [1:0][7:0]  o_form_byte,
  output logic       [      1:0] o_in_corr,
  output logic       [      1:0] o_in_comp,
  output logic       [      1:0] o_in_fcs,
  output logic       [1:0][1:0]  o_fcs_idx
);

  logic [2:0]       last_beat;
  logic             head_last;
  logic             hi_valid;
  logic [POS_W-1:0] byte_pos;
  logic [1:0][7:0]  form_byte;
  logic [1:0]       in_corr;
  logic [1:0]       in_comp;
  logic [1:0]       in_fcs;
  logic [1:0][1:0]  fcs_idx;

  always_comb begin
    last_beat  = i_head.eof ? 3'((i_head.nbytes - 5'd1) >> 1) : 3'd7;
    head_last  = (i_beat_pos == last_beat);
    hi_valid   = !i_head.eof || ({1'b0, i_beat_pos, 1'b1} < i_head.nbytes);
    byte_pos   = {1'b0, i_head.widx, i_beat_pos, 1'b0};

    for (int j = 0; j < 2; j++) begin
      logic [POS_W-1:0] at_corr;
      logic [POS_W-1:0] at_cks;
      logic [POS_W-1:0] at_comp;
      logic [POS_W-1:0] at_fcs;
      logic [POS_W-1:0] pos;
      pos        = byte_pos + POS_W'(j);
      at_corr    = pos - i_head_desc.corr_pos;
      at_cks     = pos - i_head_desc.cks_pos;
      at_comp    = pos - i_head_desc.comp_pos;
      at_fcs     = pos - i_fcs_pos;
      in_corr[j] = i_head_desc.corr && (at_corr < POS_W'(8));
      in_comp[j] = i_head_desc.comp_edit && (at_comp < POS_W'(2));
      in_fcs[j]  = i_len_known && (at_fcs < POS_W'(4));
      fcs_idx[j] = at_fcs[1:0];

      form_byte[j] = i_head.data[16*i_beat_pos+8*j +: 8];
      if (in_corr[j]) begin
        form_byte[j] = i_new_corr[8*(7-at_corr[2:0])+:8];
      end
      if (i_head_desc.cks_zero && (at_cks < POS_W'(2))) begin
        form_byte[j] = 8'd0;
      end
      if (in_comp[j]) begin
        form_byte[j] = i_comp_new[8*(1-at_comp[0])+:8];
      end
    end
    if (!hi_valid) begin
      in_corr[1] = 1'b0;
      in_comp[1] = 1'b0;
      in_fcs[1]  = 1'b0;
    end
  end

  assign o_head_last = head_last;
  assign o_hi_valid  = hi_valid;
  assign o_byte_pos  = byte_pos;
  assign o_form_byte = form_byte;
  assign o_in_corr   = in_corr;
  assign o_in_comp   = in_comp;
  assign o_in_fcs    = in_fcs;
  assign o_fcs_idx   = fcs_idx;

endmodule
