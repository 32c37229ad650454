// =============================================================================
// zt_corr_out.sv : FCS insertion and transmit beat register
// =============================================================================

module zt_corr_out
  import zt_pkg::*;
  import zt_corr_pkg::*;
(
  input  logic       i_clk,
  input  logic       i_rst_n,

  // Only the data, frame marks and FCS fields are read
  /* verilator lint_off UNUSEDSIGNAL */
  input  form_beat_t i_form,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic       i_take,
  input  logic       i_consume,
  input  logic       i_underrun,

  output tx_beat_t   o_beat
);

  tx_beat_t    beat_r;
  tx_beat_t    beat_nxt;
  logic [31:0] crc_r;
  logic [31:0] crc_nxt;

  // ===========================================================================
  // FCS insertion
  // ===========================================================================

  logic [31:0] crc_base;
  logic [31:0] crc_low;
  logic [31:0] crc_mid;
  logic [31:0] crc_high;
  logic [7:0]  out_low;
  logic [7:0]  out_high;

  function automatic logic [7:0] fcs_byte(input logic [31:0] crc, input logic [1:0] idx,
                                          input logic bad);
    logic [31:0] fcs;
    fcs = bad ? crc : ~crc;
    return fcs[8*idx+:8];
  endfunction

  zt_corr_crc u_crc_low (
    .i_crc  (crc_base),
    .i_data (i_form.data[7:0]),
    .o_crc  (crc_low)
  );

  zt_corr_crc u_crc_high (
    .i_crc  (crc_mid),
    .i_data (i_form.data[15:8]),
    .o_crc  (crc_high)
  );

  always_comb begin
    crc_base = i_form.sof ? 32'hFFFF_FFFF : crc_r;
    crc_mid  = i_form.fcs[0] ? crc_base : crc_low;
    out_low  = i_form.fcs[0] ? fcs_byte(crc_base, i_form.fcs_idx0, i_form.bad) :
                               i_form.data[7:0];
    out_high = i_form.fcs[1] ? fcs_byte(crc_mid, i_form.fcs_idx1, i_form.bad) :
                               i_form.data[15:8];

    beat_nxt = beat_r;
    crc_nxt  = crc_r;
    if (i_consume) begin
      beat_nxt.valid = 1'b0;
    end
    if (i_take) begin
      beat_nxt.valid    = 1'b1;
      beat_nxt.sof      = i_form.sof;
      beat_nxt.eof      = i_form.eof;
      beat_nxt.hi_valid = i_form.hi_valid;
      beat_nxt.data     = {out_high, out_low};
      beat_nxt.err      = 1'b0;
      crc_nxt           = (i_form.fcs[1] || !i_form.hi_valid) ? crc_mid : crc_high;
    end else if (i_underrun) begin
      beat_nxt.valid    = 1'b1;
      beat_nxt.sof      = 1'b0;
      beat_nxt.eof      = 1'b1;
      beat_nxt.hi_valid = 1'b1;
      beat_nxt.data     = '0;
      beat_nxt.err      = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= '0;
      crc_r  <= '1;
    end else begin
      beat_r <= beat_nxt;
      crc_r  <= crc_nxt;
    end
  end

  assign o_beat = beat_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_beat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_r.valid && !i_consume |=> $stable(
    beat_r
  ))
  else $error("transmit beat changed while waiting");

  // FCS region is the last four bytes
  logic [2:0] fcs_count_r;
  logic       fcs_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fcs_count_r <= '0;
      fcs_seen_r  <= 1'b0;
    end else if (i_take) begin
      if (i_form.eof) begin
        fcs_count_r <= '0;
        fcs_seen_r  <= 1'b0;
      end else begin
        fcs_count_r <= fcs_count_r + 3'(i_form.fcs[0]) + 3'(i_form.fcs[1]);
        fcs_seen_r  <= fcs_seen_r || (|i_form.fcs);
      end
    end else if (i_underrun) begin
      fcs_count_r <= '0;
      fcs_seen_r  <= 1'b0;
    end
  end

  a_fcs_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_take && fcs_seen_r |-> i_form.fcs[0] && (i_form.fcs[1] || !i_form.hi_valid))
  else $error("data byte after the FCS began");

  a_fcs_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_take && i_form.eof |->
      fcs_count_r + 3'(i_form.fcs[0]) + 3'(i_form.fcs[1] && i_form.hi_valid) == 3'd4)
  else $error("frame left without exactly four FCS bytes");

  a_fcs_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_take && i_form.fcs[0] |-> i_form.fcs_idx0 == fcs_count_r[1:0])
  else $error("FCS bytes out of order");
`endif

endmodule
